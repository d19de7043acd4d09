// SECDED (72,64) decoder

module tsd_secded_dec
  import tsd_pkg::*;
(
  input  logic [CodeW-1:0]  code_i,
  output logic [WordW-1:0]  data_o,
  output logic              corrected_o,
  output logic              uncorrectable_o,
  output logic [CheckW-1:0] syndrome_o
);

  logic [WordW-1:0]  data;
  logic [CheckW-1:0] check;
  logic [CheckW-1:0] syndrome;
  logic [WordW-1:0]  data_flip;
  logic [CheckW-1:0] check_flip;
  logic              data_hit;
  logic              check_hit;

  assign data  = code_i[WordW-1:0];
  assign check = code_i[CodeW-1:WordW];

  // Recompute the check bits
  assign syndrome = tsd_secded_pkg::check_bits(data) ^ check;

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned i = 0; i < WordW; i++) begin
      data_flip[i] = (syndrome == tsd_secded_pkg::column(tsd_secded_pkg::BitIndexW'(i)));
    end
  end

  // Match the syndrome against every check column
  always_comb begin
    for (int unsigned r = 0; r < CheckW; r++) begin
      check_flip[r] = (syndrome == CheckW'(1 << r));
    end
  end

  assign data_hit  = |data_flip;
  assign check_hit = |check_flip;

  // Correct a single error, flag anything else that is nonzero
  assign data_o          = data ^ data_flip;
  assign corrected_o     = data_hit | check_hit;
  assign uncorrectable_o = (syndrome != '0) & ~data_hit & ~check_hit;
  assign syndrome_o      = syndrome;

endmodule
