// One-read one-write RAM test lane

module tb_ram_1r1w_lane #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk_i,
  input  logic        run_i,
  output int unsigned passed_o,
  output int unsigned failed_o,
  output int unsigned same_row_o
);
  import tsd_stim_pkg::*;
  localparam int unsigned StimStream = StreamLane + (Depth << 12) + (Width << 1) + 1;

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic [Width-1:0] model[Depth];
  bit               written[Depth];
  logic             read_due;
  logic [Width-1:0] read_expected;

  tsd_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data)
  );

  // Draw a random row
  function automatic logic [Width-1:0] random_row();
    logic [Width-1:0] row;
    for (int unsigned i = 0; i < Width; i++) begin
      row[i] = 1'(stim_word(StimStream));
    end
    return row;
  endfunction

  initial begin
    passed_o   = 0;
    failed_o   = 0;
    same_row_o = 0;
    rd_en      = 1'b0;
    wr_en      = 1'b0;
    rd_addr    = '0;
    wr_addr    = '0;
    wr_data    = '0;
    read_due   = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      written[i] = 1'b0;
    end
  end

  // Check last cycle's read against the row as it was before a write on the same edge
  always @(posedge clk_i) begin
    if (read_due) begin
      if (rd_data === read_expected) begin
        passed_o++;
      end else begin
        failed_o++;
        if (failed_o <= 10) begin
          $error("tb_ram_1r1w_lane %0dx%0d: read %h, expected %h", Depth, Width, rd_data,
                 read_expected);
        end
      end
    end
    read_due = rd_en && written[rd_addr];
    if (rd_en) begin
      read_expected = model[rd_addr];
      if (wr_en && (wr_addr == rd_addr) && written[rd_addr]) begin
        same_row_o++;
      end
    end
    if (wr_en) begin
      model[wr_addr]   = wr_data;
      written[wr_addr] = 1'b1;
    end

    #1;
    rd_en   = run_i && (stim_range(StimStream, 3) != 0);
    wr_en   = run_i && (stim_range(StimStream, 3) != 0);
    wr_addr = AddrW'(stim_range(StimStream, Depth - 1));
    rd_addr = (stim_range(StimStream, 3) == 0) ? wr_addr : AddrW'(stim_range(StimStream, Depth - 1));
    wr_data = random_row();
  end

endmodule
