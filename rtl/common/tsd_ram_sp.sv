// Single-port RAM wrapper

module tsd_ram_sp #(
  parameter  int unsigned Depth = 128,
  parameter  int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // Arrays above this size go to macros, smaller ones stay in flops
  localparam int unsigned FlopMaxBits = 4096;

  // Macro shape by depth: 64 rows use 64x256, 128 rows use 128x64, and multiples of 256
  // rows stack 256x256 macros, or 256x64 macros for rows of 64 bits or fewer.
  localparam bit          UseMacro  = (Depth * Width) > FlopMaxBits;
  localparam int unsigned MacroRows = (Depth == 64) ? 64 : (Depth == 128) ? 128 : 256;
  localparam bit          Narrow256 = (MacroRows == 256) && (Width <= 64);
  localparam int unsigned MacroBits = ((Depth == 128) || Narrow256) ? 64 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroRows);
  localparam int unsigned Columns   = (Width + MacroBits - 1) / MacroBits;
  localparam int unsigned Stacks    = (Depth + MacroRows - 1) / MacroRows;
  localparam int unsigned PadW      = Columns * MacroBits;
  localparam int unsigned StackW    = (Stacks > 1) ? $clog2(Stacks) : 1;

  // Read data follows the address by one cycle and is valid only in the cycle after a read.
  // A write is a whole row, because the macros have no write mask.
  if (!UseMacro) begin : gen_flops
    logic [Width-1:0] mem[Depth];
    logic [Width-1:0] rdata_q;

    // Write the row
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    // Read the row
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros
    logic [PadW-1:0]              wdata_pad;
    logic [Stacks-1:0][PadW-1:0]  rdata_stack;
    logic [Stacks-1:0]            stack_sel;

    // Pad columns above Width are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadW-1:0]              rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // Refuse a depth that no macro shape tiles
    if ((Depth != 64) && (Depth != 128) && ((Depth % 256) != 0)) begin : gen_bad_depth
      $error("tsd_ram_sp: no macro shape for Depth %0d", Depth);
    end

    assign wdata_pad = PadW'(wdata_i);

    // Decode the stack from the upper address bits
    if (Stacks > 1) begin : gen_stack_decode
      logic [StackW-1:0] stack_rd_q;

      always_comb begin
        for (int unsigned s = 0; s < Stacks; s++) begin
          stack_sel[s] = (addr_i[AddrW-1:MacroAddrW] == StackW'(s));
        end
      end

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          stack_rd_q <= addr_i[AddrW-1:MacroAddrW];
        end
      end

      // Select the stack that was read
      assign rdata_pad = rdata_stack[stack_rd_q];
    end else begin : gen_one_stack
      assign stack_sel = 1'b1;
      assign rdata_pad = rdata_stack[0];
    end

    // Place the macro grid
    for (genvar s = 0; s < Stacks; s++) begin : gen_stack
      for (genvar c = 0; c < Columns; c++) begin : gen_column
        if (MacroRows == 64) begin : gen_64x256
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && stack_sel[s]),
            .we_in  (we_i),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .wd_in  (wdata_pad[c*MacroBits+:MacroBits]),
            .rd_out (rdata_stack[s][c*MacroBits+:MacroBits])
          );
        end else if (MacroRows == 128) begin : gen_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && stack_sel[s]),
            .we_in  (we_i),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .wd_in  (wdata_pad[c*MacroBits+:MacroBits]),
            .rd_out (rdata_stack[s][c*MacroBits+:MacroBits])
          );
        end else if (Narrow256) begin : gen_256x64
          fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && stack_sel[s]),
            .we_in  (we_i),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .wd_in  (wdata_pad[c*MacroBits+:MacroBits]),
            .rd_out (rdata_stack[s][c*MacroBits+:MacroBits])
          );
        end else begin : gen_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && stack_sel[s]),
            .we_in  (we_i),
            .addr_in(addr_i[MacroAddrW-1:0]),
            .wd_in  (wdata_pad[c*MacroBits+:MacroBits]),
            .rd_out (rdata_stack[s][c*MacroBits+:MacroBits])
          );
        end
      end
    end

    assign rdata_o = rdata_pad[Width-1:0];
  end

endmodule
