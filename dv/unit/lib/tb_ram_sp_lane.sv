// Single-port RAM test lane

module tb_ram_sp_lane #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk_i,
  input  logic        run_i,
  output int unsigned passed_o,
  output int unsigned failed_o
);
  import tsd_stim_pkg::*;
  localparam int unsigned StimStream = StreamLane + (Depth << 12) + (Width << 1);

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model[Depth];
  bit               written[Depth];
  logic             read_due;
  logic [Width-1:0] read_expected;

  tsd_ram_sp #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i  (clk_i),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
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
    passed_o = 0;
    failed_o = 0;
    req      = 1'b0;
    we       = 1'b0;
    addr     = '0;
    wdata    = '0;
    read_due = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      written[i] = 1'b0;
    end
  end

  // Check last cycle's read, take this cycle's operation, then drive the next
  always @(posedge clk_i) begin
    if (read_due) begin
      if (rdata === read_expected) begin
        passed_o++;
      end else begin
        failed_o++;
        if (failed_o <= 10) begin
          $error("tb_ram_sp_lane %0dx%0d: read %h, expected %h", Depth, Width, rdata,
                 read_expected);
        end
      end
    end
    read_due = req && !we && written[addr];
    if (req && !we) begin
      read_expected = model[addr];
    end
    if (req && we) begin
      model[addr]   = wdata;
      written[addr] = 1'b1;
    end

    #1;
    req   = run_i && (stim_range(StimStream, 3) != 0);
    we    = 1'(stim_range(StimStream, 1));
    addr  = AddrW'(stim_range(StimStream, Depth - 1));
    wdata = random_row();
  end

endmodule
