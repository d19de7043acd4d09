// APB4 register master

module tsd_apb_master
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  psel_o,
    output logic                  penable_o,
    output logic                  pwrite_o,
    output logic [  ApbAddrW-1:0] paddr_o,
    output logic [  ApbDataW-1:0] pwdata_o,
    output logic [ApbDataW/8-1:0] pstrb_o,
    output logic [           2:0] pprot_o,
    input  logic [  ApbDataW-1:0] prdata_i,
    input  logic                  pready_i,
    input  logic                  pslverr_i
);

  localparam int unsigned WaitLimit = 1000;

  longint last_reset;

  // Note the last cycle in reset, after which the port must answer without wait states
  always @(posedge clk_i) begin
    if (!rst_ni) last_reset = cycle;
  end

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input bit write, input logic [ApbAddrW-1:0] addr,
                          input logic [ApbDataW-1:0] wdata, output logic [ApbDataW-1:0] rdata,
                          output logic slverr, input logic [ApbDataW/8-1:0] strobe = '1);
    int unsigned waited;
    @(negedge clk_i);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : '0;
    pstrb_o = write ? strobe : '0;
    @(negedge clk_i);
    penable_o = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i && rst_ni) break;
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("APB transfer to 0x%03x never completed", addr));
        break;
      end
    end
    if ((waited > 0) && (cycle - last_reset > 8 + (build_l2 ? l2_sweep_cycles : 0))) begin
      fail($sformatf("APB transfer to 0x%03x waited %0d cycles outside reset", addr, waited));
    end
    rdata  = prdata_i;
    slverr = pslverr_i;
    @(negedge clk_i);
    psel_o = 1'b0;
    penable_o = 1'b0;
  endtask

  task automatic write_reg(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                           output logic slverr, input logic [ApbDataW/8-1:0] strobe = '1);
    logic [ApbDataW-1:0] unused;
    transfer(1'b1, addr, data, unused, slverr, strobe);
  endtask

  task automatic read_reg(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data,
                          output logic slverr);
    transfer(1'b0, addr, '0, data, slverr);
  endtask

endmodule
