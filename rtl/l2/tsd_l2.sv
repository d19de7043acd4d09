// Shared L2

module tsd_l2
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bus agent
    output bus_req_t    mem_bus_req_o,
    output bus_req_t    mem_bus_next_o,
    input  logic        bus_mem_grant_i,
    input  bus_snoop_t  bus_mem_snoop_i,
    output bus_sresp_t  mem_bus_sresp_o,
    input  bus_commit_t bus_mem_commit_i,
    output bus_beat_t   mem_bus_beat_o,
    input  logic        bus_mem_beat_ready_i,
    input  bus_beat_t   bus_mem_beat_i,
    output bus_cmpl_t   mem_bus_cmpl_o,

    // AXI4 master
    output axi_req_t l2_axi_req_o,
    input  axi_rsp_t axi_l2_rsp_i,

    // Error logs, injection, maintenance and the reset sweep
    output err_event_t               mem_regs_err_o,
    output err_event_t [L2Banks-1:0] l2_regs_err_o,
    input  inj_ctrl_t  [L2Banks-1:0] regs_l2_inj_i,
    output inj_done_t  [L2Banks-1:0] l2_regs_inj_done_o,
    input  maint_req_t [L2Banks-1:0] regs_l2_maint_i,
    output logic       [L2Banks-1:0] l2_regs_maint_done_o,
    output logic                     l2_top_sweep_o
);

  // The register block sizes its L2 ports by its own count of L2 error sources
  if (L2Banks != ErrL2Banks) begin : gen_bad_banks
    $error("tsd_l2: L2Banks differs from the register block's ErrL2Banks");
  end

  // Bank ports
  bus_sresp_t  [L2Banks-1:0] bank_sresp;
  bus_req_t    [L2Banks-1:0] bank_req;
  logic        [L2Banks-1:0] bank_req_ready;
  bus_beat_t   [L2Banks-1:0] bank_beat;
  logic        [L2Banks-1:0] bank_beat_ready;
  bus_cmpl_t   [L2Banks-1:0] bank_cmpl;
  logic        [L2Banks-1:0] bank_cmpl_ready;
  logic        [L2Banks-1:0] bank_sweep;
  l2_rd_req_t  [L2Banks-1:0] bank_rd;
  logic        [L2Banks-1:0] bank_rd_ready;
  l2_rd_beat_t [L2Banks-1:0] bank_rd_beat;
  l2_wr_beat_t [L2Banks-1:0] bank_wr;
  logic        [L2Banks-1:0] bank_wr_ready;
  l2_wr_rsp_t  [L2Banks-1:0] bank_wrsp;

  // Place the banks
  for (genvar b = 0; b < L2Banks; b++) begin : gen_bank
    tsd_l2_bank #(
        .BankId(L2BankW'(b))
    ) u_bank (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .bus_bank_snoop_i      (bus_mem_snoop_i),
        .bank_bus_sresp_o      (bank_sresp[b]),
        .bus_bank_commit_i     (bus_mem_commit_i),
        .bank_bus_req_o        (bank_req[b]),
        .bus_bank_req_ready_i  (bank_req_ready[b]),
        .bank_bus_beat_o       (bank_beat[b]),
        .bus_bank_beat_ready_i (bank_beat_ready[b]),
        .bus_bank_beat_i       (bus_mem_beat_i),
        .bank_bus_cmpl_o       (bank_cmpl[b]),
        .bus_bank_cmpl_ready_i (bank_cmpl_ready[b]),
        .bank_mem_rd_o         (bank_rd[b]),
        .mem_bank_rd_ready_i   (bank_rd_ready[b]),
        .mem_bank_rd_i         (bank_rd_beat[b]),
        .bank_mem_wr_o         (bank_wr[b]),
        .mem_bank_wr_ready_i   (bank_wr_ready[b]),
        .mem_bank_wrsp_i       (bank_wrsp[b]),
        .bank_regs_err_o       (l2_regs_err_o[b]),
        .regs_bank_inj_i       (regs_l2_inj_i[b]),
        .bank_regs_inj_done_o  (l2_regs_inj_done_o[b]),
        .regs_bank_maint_i     (regs_l2_maint_i[b]),
        .bank_regs_maint_done_o(l2_regs_maint_done_o[b]),
        .bank_top_sweep_o      (bank_sweep[b])
    );
  end

  // Place the memory side: the bank picks, the BackInvalidate queue and the AXI port
  tsd_l2_mem u_mem (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bank_mem_sresp_i     (bank_sresp),
      .bank_mem_req_i       (bank_req),
      .mem_bank_req_ready_o (bank_req_ready),
      .bank_mem_beat_i      (bank_beat),
      .mem_bank_beat_ready_o(bank_beat_ready),
      .bank_mem_cmpl_i      (bank_cmpl),
      .mem_bank_cmpl_ready_o(bank_cmpl_ready),
      .bank_mem_rd_i        (bank_rd),
      .mem_bank_rd_ready_o  (bank_rd_ready),
      .mem_bank_rd_o        (bank_rd_beat),
      .bank_mem_wr_i        (bank_wr),
      .mem_bank_wr_ready_o  (bank_wr_ready),
      .mem_bank_wrsp_o      (bank_wrsp),
      .bank_mem_sweep_i     (bank_sweep),
      .mem_bus_req_o        (mem_bus_req_o),
      .mem_bus_next_o       (mem_bus_next_o),
      .bus_mem_grant_i      (bus_mem_grant_i),
      .mem_bus_sresp_o      (mem_bus_sresp_o),
      .mem_bus_beat_o       (mem_bus_beat_o),
      .bus_mem_beat_ready_i (bus_mem_beat_ready_i),
      .mem_bus_cmpl_o       (mem_bus_cmpl_o),
      .l2_axi_req_o         (l2_axi_req_o),
      .axi_l2_rsp_i         (axi_l2_rsp_i),
      .mem_regs_err_o       (mem_regs_err_o),
      .mem_top_sweep_o      (l2_top_sweep_o)
  );

endmodule
