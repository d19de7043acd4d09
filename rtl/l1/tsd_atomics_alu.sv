// AMO arithmetic

module tsd_atomics_alu
  import tsd_pkg::*;
(
  input  amo_fn_e            amo_fn_i,
  input  logic [ByteEnW-1:0] be_i,
  input  logic [WordW-1:0]   memory_i,
  input  logic [WordW-1:0]   operand_i,
  output logic [WordW-1:0]   result_o
);

  localparam int unsigned HalfW = WordW / 2;

  logic             wide;
  logic             is_signed;
  logic [HalfW:0]   low_sum;
  logic [HalfW-1:0] high_sum;
  logic [HalfW-1:0] high_sum_carry;
  logic [WordW-1:0] sum;
  logic             high_less;
  logic             high_equal;
  logic             low_less;
  logic             a_less;
  logic [WordW-1:0] value;

  assign wide      = (be_i == 8'hff);
  assign is_signed = (amo_fn_i == AMO_MIN) || (amo_fn_i == AMO_MAX);

  // Add and compare the operands by halves, the high half for both carries, since a 64-bit
  // carry chain does not fit the stage at the slow corner. The operands come in already taken
  // from their half and extended.
  assign low_sum        = {1'b0, memory_i[HalfW-1:0]} + {1'b0, operand_i[HalfW-1:0]};
  assign high_sum       = memory_i[WordW-1:HalfW] + operand_i[WordW-1:HalfW];
  assign high_sum_carry = HalfW'(({memory_i[WordW-1:HalfW], 1'b1}
                                  + {operand_i[WordW-1:HalfW], 1'b1}) >> 1);
  assign sum            = {low_sum[HalfW] ? high_sum_carry : high_sum, low_sum[HalfW-1:0]};

  assign high_less  = is_signed
                    ? ($signed(memory_i[WordW-1:HalfW]) < $signed(operand_i[WordW-1:HalfW]))
                    : (memory_i[WordW-1:HalfW] < operand_i[WordW-1:HalfW]);
  assign high_equal = memory_i[WordW-1:HalfW] == operand_i[WordW-1:HalfW];
  assign low_less   = memory_i[HalfW-1:0] < operand_i[HalfW-1:0];
  assign a_less     = high_less || (high_equal && low_less);

  always_comb begin
    unique case (amo_fn_i)
      AMO_SWAP: value = operand_i;
      AMO_ADD:  value = sum;
      AMO_XOR:  value = memory_i ^ operand_i;
      AMO_AND:  value = memory_i & operand_i;
      AMO_OR:   value = memory_i | operand_i;
      AMO_MIN,
      AMO_MINU: value = a_less ? memory_i : operand_i;
      AMO_MAX,
      AMO_MAXU: value = a_less ? operand_i : memory_i;
      default:  value = operand_i;
    endcase
  end

  // Sign-extend a word result
  assign result_o = wide ? value : {{HalfW{value[HalfW-1]}}, value[HalfW-1:0]};

endmodule
