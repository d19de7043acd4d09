// Library testbench reference code

package tsd_lib_tb_pkg;
  import tsd_stim_pkg::*;

  localparam int unsigned DataBits  = 64;
  localparam int unsigned CheckBits = 8;
  localparam int unsigned CodeBits  = DataBits + CheckBits;

  // Column of a data bit: the 3-of-8 patterns in lexicographic order, then 8'h1f rotated
  function automatic logic [CheckBits-1:0] ref_column(input int unsigned bit_index);
    int unsigned n;
    logic [CheckBits-1:0] pattern;
    if (bit_index >= 56) begin
      pattern = 8'h1f;
      for (int unsigned s = 0; s < bit_index - 56; s++) begin
        pattern = {pattern[CheckBits-2:0], pattern[CheckBits-1]};
      end
      return pattern;
    end
    n = 0;
    for (int unsigned a = 0; a < CheckBits; a++) begin
      for (int unsigned b = a + 1; b < CheckBits; b++) begin
        for (int unsigned c = b + 1; c < CheckBits; c++) begin
          if (n == bit_index) begin
            pattern    = '0;
            pattern[a] = 1'b1;
            pattern[b] = 1'b1;
            pattern[c] = 1'b1;
            return pattern;
          end
          n++;
        end
      end
    end
    return '0;
  endfunction

  // Encode one word: check bits above the data, all inverted for poison
  function automatic logic [CodeBits-1:0] ref_encode(input logic [DataBits-1:0] data,
                                                     input logic poison);
    logic [CheckBits-1:0] check;
    check = '0;
    for (int unsigned i = 0; i < DataBits; i++) begin
      if (data[i]) begin
        check ^= ref_column(i);
      end
    end
    if (poison) begin
      check = ~check;
    end
    return {check, data};
  endfunction

  // Draw a 64-bit random word
  function automatic logic [DataBits-1:0] random_word();
    return stim_dword(StreamTest);
  endfunction

endpackage
