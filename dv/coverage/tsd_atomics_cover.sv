// Atomics cover points

module tsd_atomics_cover
  import tsd_pkg::*;
  import tsd_atomics_pkg::*;
#(
  parameter int unsigned WindowBits = 1
) (
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                      clk_i,
  input logic                                      rst_ni,
  input logic                                      a2_valid_i,
  input au_kind_e                                  a2_kind_i,
  input logic                                      a2_from_mshr_i,
  input logic                                      a2_sc_ok_i,
  input logic                                      a1_drop_i,
  input logic                                      a2_drop_i,
  input logic [ThreadsPerCore-1:0][WindowBits-1:0] window_i,
  input logic [ThreadsPerCore-1:0]                 sc_busy_i,
  input logic [ThreadsPerCore-1:0]                 block_kill_i,
  input au_line_t [ThreadsPerCore-1:0]             resv_i,
  input logic [ThreadsPerCore-1:0]                 resv_clear_i,
  input au_done_t                                  done_i,
  input au_req_t                                   cp_au_req_i,
  input logic                                      reopen_any_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic timed_out;
  logic closed_by_sc;
  logic closed_by_request;
  logic reservation_cleared;

  // Find how each open window ends
  always_comb begin
    timed_out         = 1'b0;
    closed_by_sc      = 1'b0;
    closed_by_request = 1'b0;
    reservation_cleared = 1'b0;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      if (resv_i[t].valid && resv_clear_i[t]) begin
        reservation_cleared = 1'b1;
      end
      if (window_i[t][WindowBits-1]) begin
        if ((window_i[t][WindowCountW-1:0] <= WindowCountW'(1)) && !sc_busy_i[t]) begin
          timed_out = 1'b1;
        end
        if (done_i.valid && (done_i.kind == AU_SC) && (done_i.thread == ThreadW'(t))) begin
          closed_by_sc = 1'b1;
        end
        if (cp_au_req_i.valid && (cp_au_req_i.thread == ThreadW'(t))
            && (cp_au_req_i.op != OP_SC) && (cp_au_req_i.op != OP_FENCE)) begin
          closed_by_request = 1'b1;
        end
      end
    end
  end

  // LR and SC results
  lr_done: cover property (@(posedge clk_i) rst_ni && a2_valid_i && (a2_kind_i == AU_LR));
  sc_success: cover property (@(posedge clk_i) rst_ni && a2_valid_i && (a2_kind_i == AU_SC)
                             && a2_sc_ok_i);
  sc_failure: cover property (@(posedge clk_i) rst_ni && a2_valid_i && (a2_kind_i == AU_SC)
                             && !a2_sc_ok_i);
  sc_through_upgrade: cover property (@(posedge clk_i) rst_ni && a2_valid_i
                                     && (a2_kind_i == AU_SC) && a2_from_mshr_i && a2_sc_ok_i);
  amo_from_mshr: cover property (@(posedge clk_i) rst_ni && a2_valid_i && (a2_kind_i == AU_AMO)
                                && a2_from_mshr_i);
  atomic_dropped_in_window: cover property (@(posedge clk_i) rst_ni && (a1_drop_i || a2_drop_i));

  // Forward-progress windows
  window_opened: cover property (@(posedge clk_i) rst_ni && reopen_any_i);
  window_timed_out: cover property (@(posedge clk_i) rst_ni && timed_out);
  window_closed_by_sc: cover property (@(posedge clk_i) rst_ni && closed_by_sc);
  window_closed_by_other_request: cover property (@(posedge clk_i) rst_ni && closed_by_request);
  window_block_after_kill: cover property (@(posedge clk_i) rst_ni && (block_kill_i != '0));
  reservation_lost: cover property (@(posedge clk_i) rst_ni && reservation_cleared);

endmodule
