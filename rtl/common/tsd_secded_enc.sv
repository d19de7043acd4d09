// SECDED (72,64) encoder

module tsd_secded_enc
  import tsd_pkg::*;
(
  input  logic [WordW-1:0] data_i,
  input  logic             poison_i,
  output logic [CodeW-1:0] code_o
);

  logic [CheckW-1:0] check;

  // Compute check bits, inverted for a poisoned word
  assign check  = tsd_secded_pkg::check_bits(data_i)
                ^ ({CheckW{poison_i}} & tsd_secded_pkg::PoisonSyndrome);

  assign code_o = {check, data_i};

endmodule
