// One-read one-write RAM wrapper

module tsd_ram_1r1w #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [Width-1:0] rd_data_o,
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [Width-1:0] wr_data_i
);

  // Arrays above this size go to register-file macros, smaller ones stay in flops
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit          UseMacro    = (Depth * Width) > FlopMaxBits;
  localparam int unsigned MacroBits   = 64;
  localparam int unsigned Columns     = (Width + MacroBits - 1) / MacroBits;
  localparam int unsigned PadW        = Columns * MacroBits;

  // Read data follows the address by one cycle and is valid only in the cycle after a read.
  // A read of the row written on the same edge returns the old data.
  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rd_data_q;

    // Write the row
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    // Read the row
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;

  end else begin : gen_macros
    logic [PadW-1:0] wr_data_pad;

    // Pad columns above Width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadW-1:0] rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Refuse a depth that no register-file macro has
    if ((Depth != 64) && (Depth != 128)) begin : gen_bad_depth
      $error("tsd_ram_1r1w: no macro shape for Depth %0d", Depth);
    end

    assign wr_data_pad = PadW'(wr_data_i);

    // Place the macro columns with every mask bit set, so each write is a whole row
    for (genvar c = 0; c < Columns; c++) begin : gen_column
      if (Depth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .wen_in   (wr_en_i),
          .raddr_in (rd_addr_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_pad[c*MacroBits+:MacroBits]),
          .wmask_in ({MacroBits{1'b1}}),
          .rdata_out(rd_data_pad[c*MacroBits+:MacroBits])
        );
      end else begin : gen_128x64
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (rd_en_i),
          .wen_in   (wr_en_i),
          .raddr_in (rd_addr_i),
          .waddr_in (wr_addr_i),
          .wdata_in (wr_data_pad[c*MacroBits+:MacroBits]),
          .wmask_in ({MacroBits{1'b1}}),
          .rdata_out(rd_data_pad[c*MacroBits+:MacroBits])
        );
      end
    end

    assign rd_data_o = rd_data_pad[Width-1:0];
  end

endmodule
