// APB register block checker

module tsd_apb_regs_chk
  import tsd_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,

  // APB4 slave
  input logic                  apb_psel_i,
  input logic                  apb_penable_i,
  input logic                  apb_pwrite_i,
  input logic [ApbAddrW-1:0]   apb_paddr_i,
  input logic [ApbDataW-1:0]   apb_pwdata_i,
  input logic [ApbDataW/8-1:0] apb_pstrb_i,
  input logic [ApbDataW-1:0]   apb_prdata_o,
  input logic                  apb_pready_o,
  input logic                  apb_pslverr_o,

  // Interrupt and log state
  input logic                  regs_irq_o,
  input logic [7:0]            status_q,
  input logic [7:0]            irq_en_q,
  input logic [31:0]           count_q,
  input logic                  write_count
);

  logic setup;
  logic access;

  assign setup  = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i;

  // Enter the access phase only from the setup phase
  a_enable_sel: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_penable_i |-> apb_psel_i);

  a_setup_access: assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup |=> access);

  a_access_from_setup: assert property (@(posedge clk_i) disable iff (!rst_ni)
    access |-> $past(setup) || $past(access && !apb_pready_o));

  // Hold the transfer from setup to its end
  a_setup_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup |=> $stable({apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i}));

  a_wait_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !apb_pready_o |=> access &&
      $stable({apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i}));

  // Report an error only at the end of a transfer
  a_slverr_end: assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_pslverr_o |-> access && apb_pready_o);

  // Return known data on every completed read
  a_rdata_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && apb_pready_o && !apb_pwrite_i |-> !$isunknown(apb_prdata_o));

  // Complete nothing while in reset
  a_reset_ready: assert property (@(posedge clk_i)
    !rst_ni |-> !apb_pready_o && !regs_irq_o);

  // Raise the interrupt one cycle after an enabled status bit
  a_irq: assert property (@(posedge clk_i) disable iff (!rst_ni)
    1'b1 |=> (regs_irq_o == $past((status_q & irq_en_q) != '0)));

  // Let the count fall only through a clear
  a_count_rises: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_count |=> count_q >= $past(count_q));

endmodule
