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

  logic                  wide;
  logic                  high;
  logic                  is_signed;
  logic [HalfW-1:0]      memory_half;
  logic [HalfW-1:0]      operand_half;
  logic [WordW-1:0]      a;
  logic [WordW-1:0]      b;
  logic [WordW-1:0]      sum;
  logic [WordW:0]        difference;
  logic                  a_less;
  logic [WordW-1:0]      value;

  assign wide      = (be_i == 8'hff);
  assign high      = be_i[4];
  assign is_signed = (amo_fn_i == AMO_MIN) || (amo_fn_i == AMO_MAX);

  // Take a word operation's operands from its half and extend them to 64 bits
  assign memory_half  = high ? memory_i[WordW-1:HalfW] : memory_i[HalfW-1:0];
  assign operand_half = high ? operand_i[WordW-1:HalfW] : operand_i[HalfW-1:0];

  always_comb begin
    if (wide) begin
      a = memory_i;
      b = operand_i;
    end else begin
      a = {{HalfW{is_signed && memory_half[HalfW-1]}}, memory_half};
      b = {{HalfW{is_signed && operand_half[HalfW-1]}}, operand_half};
    end
  end

  // Compare through one 65-bit subtract, sign bits extended only for min and max
  assign sum        = a + b;
  assign difference = {is_signed && a[WordW-1], a} - {is_signed && b[WordW-1], b};
  assign a_less     = difference[WordW];

  always_comb begin
    unique case (amo_fn_i)
      AMO_SWAP: value = b;
      AMO_ADD:  value = sum;
      AMO_XOR:  value = a ^ b;
      AMO_AND:  value = a & b;
      AMO_OR:   value = a | b;
      AMO_MIN,
      AMO_MINU: value = a_less ? a : b;
      AMO_MAX,
      AMO_MAXU: value = a_less ? b : a;
      default:  value = b;
    endcase
  end

  // Sign-extend a word result
  assign result_o = wide ? value : {{HalfW{value[HalfW-1]}}, value[HalfW-1:0]};

endmodule
