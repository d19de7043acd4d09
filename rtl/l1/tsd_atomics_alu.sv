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
  logic [WordW-1:0] sum;
  logic             a_less;
  logic [WordW-1:0] value;

  assign wide      = (be_i == 8'hff);
  assign is_signed = (amo_fn_i == AMO_MIN) || (amo_fn_i == AMO_MAX);

  // Add and compare the operands, which come in already taken from their half and extended
  assign sum    = memory_i + operand_i;
  assign a_less = is_signed ? ($signed(memory_i) < $signed(operand_i)) : (memory_i < operand_i);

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
