// One-read one-write RAM wrapper with a segment write mask

module tsd_ram_1r1w_mask #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 512,
    parameter  int unsigned SegW  = 32,
    localparam int unsigned Segs  = Width / SegW,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [ Segs-1:0] wr_mask_i,
    input  logic [Width-1:0] wr_data_i
);

  // Arrays above this size go to register-file macros, smaller ones stay in flops
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseMacro = (Depth * Width) > FlopMaxBits;
  localparam int unsigned MacroBits = 64;
  localparam int unsigned MacroRows = (Depth == 64) ? 64 : 128;
  localparam int unsigned MacroAddrW = $clog2(MacroRows);
  localparam int unsigned Columns = (Width + MacroBits - 1) / MacroBits;
  localparam int unsigned Stacks = (Depth + MacroRows - 1) / MacroRows;
  localparam int unsigned StackW = (Stacks > 1) ? $clog2(Stacks) : 1;
  localparam int unsigned PadW = Columns * MacroBits;

  logic [Width-1:0] wr_bits;

  // Expand the segment mask to bits
  always_comb begin
    for (int unsigned s = 0; s < Segs; s++) begin
      wr_bits[s*SegW+:SegW] = {SegW{wr_mask_i[s]}};
    end
  end

  // Read data follows the address by one cycle and is valid only in the cycle after a read.
  // A read of the row written on the same edge returns the old data.
  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rd_data_q;

    // Write the selected segments
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= (wr_data_i & wr_bits) | (mem[wr_addr_i] & ~wr_bits);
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
    logic [  PadW-1:0]           wr_data_pad;
    logic [  PadW-1:0]           wr_mask_pad;
    logic [Stacks-1:0][PadW-1:0] rd_data_stack;
    logic [Stacks-1:0]           rd_stack_sel;
    logic [Stacks-1:0]           wr_stack_sel;

    // Pad columns above Width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PadW-1:0]           rd_data_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Refuse a depth that the register-file macros do not tile
    if ((Depth != 64) && ((Depth % 128) != 0)) begin : gen_bad_depth
      $error("tsd_ram_1r1w_mask: no macro shape for Depth %0d", Depth);
    end

    assign wr_data_pad = PadW'(wr_data_i);
    assign wr_mask_pad = PadW'(wr_bits);

    // Decode the stacks from the upper address bits
    if (Stacks > 1) begin : gen_stack_decode
      logic [StackW-1:0] rd_stack_q;

      always_comb begin
        for (int unsigned s = 0; s < Stacks; s++) begin
          rd_stack_sel[s] = (rd_addr_i[AddrW-1:MacroAddrW] == StackW'(s));
          wr_stack_sel[s] = (wr_addr_i[AddrW-1:MacroAddrW] == StackW'(s));
        end
      end

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_stack_q <= rd_addr_i[AddrW-1:MacroAddrW];
        end
      end

      assign rd_data_pad = rd_data_stack[rd_stack_q];
    end else begin : gen_one_stack
      assign rd_stack_sel = 1'b1;
      assign wr_stack_sel = 1'b1;
      assign rd_data_pad  = rd_data_stack[0];
    end

    // Place the macro grid
    for (genvar s = 0; s < Stacks; s++) begin : gen_stack
      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroRows == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_i && rd_stack_sel[s]),
              .wen_in   (wr_en_i && wr_stack_sel[s]),
              .raddr_in (rd_addr_i[MacroAddrW-1:0]),
              .waddr_in (wr_addr_i[MacroAddrW-1:0]),
              .wdata_in (wr_data_pad[c*MacroBits+:MacroBits]),
              .wmask_in (wr_mask_pad[c*MacroBits+:MacroBits]),
              .rdata_out(rd_data_stack[s][c*MacroBits+:MacroBits])
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (rd_en_i && rd_stack_sel[s]),
              .wen_in   (wr_en_i && wr_stack_sel[s]),
              .raddr_in (rd_addr_i[MacroAddrW-1:0]),
              .waddr_in (wr_addr_i[MacroAddrW-1:0]),
              .wdata_in (wr_data_pad[c*MacroBits+:MacroBits]),
              .wmask_in (wr_mask_pad[c*MacroBits+:MacroBits]),
              .rdata_out(rd_data_stack[s][c*MacroBits+:MacroBits])
          );
        end
      end
    end

    assign rd_data_o = rd_data_pad[Width-1:0];
  end

endmodule
