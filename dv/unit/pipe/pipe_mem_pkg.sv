// Memory behind the pipeline testbench's bus-side models

package pipe_mem_pkg;

  import tsd_pkg::*;

  logic [511:0] mem[logic [LineAddrW-1:0]];

  // Give every word a value made of its own address
  function automatic logic [63:0] init_word(input logic [LineAddrW-1:0] line, input int word);
    return {24'h5a5a5a, line, 3'b000, word[2:0]};
  endfunction

  function automatic logic [511:0] read_line(input logic [LineAddrW-1:0] line);
    if (!mem.exists(line)) begin
      for (int w = 0; w < 8; w++) begin
        mem[line][w*64+:64] = init_word(line, w);
      end
    end
    return mem[line];
  endfunction

  function automatic void write_line(input logic [LineAddrW-1:0] line, input logic [511:0] value);
    mem[line] = value;
  endfunction

endpackage
