// SECDED (72,64) code tables

package tsd_secded_pkg;

  import tsd_pkg::WordW;
  import tsd_pkg::CheckW;

  // Hsiao code: data bits 0 to 55 take the 56 weight-3 columns in order, bits 56 to 63 the
  // rotations of 8'h1f. Every row has 26 data bits, so each check bit is a 27-input XOR.
  localparam logic [CheckW-1:0][WordW-1:0] RowMask = '{
    64'hf8ed348d221a4420,
    64'h7cdaaa4a91152210,
    64'h3eb65926488c9108,
    64'h1f71c711c4438884,
    64'h8f0fc0f03c207842,
    64'hc7003ff003e007c1,
    64'he300000fffe0003f,
    64'hf1000000001fffff
  };

  // A poisoned word inverts every check bit. Its syndrome is all ones, which has even weight
  // and is always reported uncorrectable. One more flipped bit turns it into a correctable
  // syndrome at 16 of the 72 positions, the fewest any even pattern allows.
  localparam logic [CheckW-1:0] PoisonSyndrome = '1;

  localparam int unsigned BitIndexW = $clog2(WordW);

  // Column of one data bit in the check matrix
  function automatic logic [CheckW-1:0] column(input logic [BitIndexW-1:0] bit_index);
    logic [CheckW-1:0] result;
    for (int unsigned r = 0; r < CheckW; r++) begin
      result[r] = RowMask[r][bit_index];
    end
    return result;
  endfunction

  // Check bits of a data word
  function automatic logic [CheckW-1:0] check_bits(input logic [WordW-1:0] data);
    logic [CheckW-1:0] result;
    for (int unsigned r = 0; r < CheckW; r++) begin
      result[r] = ^(data & RowMask[r]);
    end
    return result;
  endfunction

endpackage
