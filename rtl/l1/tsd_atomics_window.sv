// Reservations and forward-progress windows

module tsd_atomics_window
  import tsd_pkg::*;
  import tsd_atomics_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  tsd_cfg_t                               cfg_au_i,

  // Events that end reservations, windows and blocks
  // The tag is read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  input  au_req_t                                cp_au_req_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [ThreadsPerCore-1:0]      lr_passed_i,
  input  au_write_t                              tp_au_write_i,
  input  au_write_t                              mf_au_write_i,
  input  au_lr_end_t                             mf_au_lr_end_i,
  input  au_line_t                               tp_au_evict_i,
  input  au_line_t                               sp_au_inval_i,
  input  au_line_t                               sp_au_commit_i,
  input  au_line_t                               sp_au_kill_i,
  // A replayed write has not written, so its wrote flag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  input  au_write_t                              tp_au_replay_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic         [ThreadsPerCore-1:0]      sc_busy_i,

  // Atomic stages
  input  au_opening_t  [AtomicStages-1:0]        opening_i,
  input  au_done_t                               done_i,
  input  au_write_t                              done_write_i,
  input  logic         [ThreadW-1:0]             entry_thread_i,
  input  logic         [LineAddrW-1:0]           entry_line_i,
  input  logic                                   entry_open_i,
  output logic                                   entry_resv_o,
  output logic                                   entry_open_ok_o,

  // Lookup of the pass in S2
  input  au_lookup_t                             tp_au_lookup_s2_i,
  output au_lookup_rsp_t                         au_tp_lookup_s2_o,

  // Protected and blocked lines
  output au_protect_t  [ThreadsPerCore-1:0]      protect_o,
  output au_line_t     [ThreadsPerCore-1:0]      block_o,
  output au_line_t     [ThreadsPerCore-1:0]      resv_o
);

  typedef struct packed {
    logic                      valid;
    logic [LineAddrW-1:0]      line;
    logic [WayW-1:0]           way;
    logic [WindowCountW-1:0]   count;
  } window_t;

  // A window that killed a snoop or replayed a write, until those complete
  typedef struct packed {
    logic                      kill;
    logic [ThreadsPerCore-1:0] replay;
    logic [LineAddrW-1:0]      line;
  } block_t;

  au_line_t    [ThreadsPerCore-1:0] resv_q;
  au_line_t    [ThreadsPerCore-1:0] resv_d;
  window_t     [ThreadsPerCore-1:0] window_q;
  window_t     [ThreadsPerCore-1:0] window_d;
  block_t      [ThreadsPerCore-1:0] block_q;
  block_t      [ThreadsPerCore-1:0] block_d;
  logic        [ThreadsPerCore-1:0] block_valid;
  logic        [ThreadsPerCore-1:0] block_new;
  logic        [ThreadsPerCore-1:0] resv_clear;
  logic        [ThreadsPerCore-1:0] window_enable;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ThreadsPerCore-1:0] window_open;
  logic        [ThreadsPerCore-1:0][ThreadsPerCore-1:0] block_replay;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ThreadsPerCore-1:0] block_enable;
  au_protect_t [ThreadsPerCore-1:0] protect;

  // Find the reservations that this cycle's events end
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      resv_clear[t] = write_clears(tp_au_write_i, ThreadW'(t), resv_q[t].line)
                   || write_clears(mf_au_write_i, ThreadW'(t), resv_q[t].line)
                   || write_clears(done_write_i, ThreadW'(t), resv_q[t].line)
                   || line_hits(tp_au_evict_i, resv_q[t].line)
                   || line_hits(sp_au_inval_i, resv_q[t].line)
                   || (done_i.valid && (done_i.kind == AU_SC) && (done_i.thread == ThreadW'(t)));
    end
  end

  // Replace the reservation at every LR of the thread. An LR that ends without setting one
  // (a clearing event on its line, a poisoned word or a fill error) still ends the older one.
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      resv_d[t] = resv_q[t];
      if (resv_clear[t]) begin
        resv_d[t].valid = 1'b0;
      end
      if (mf_au_lr_end_i.valid && (mf_au_lr_end_i.thread == ThreadW'(t))) begin
        resv_d[t].valid = 1'b0;
        resv_d[t].line  = mf_au_lr_end_i.line;
      end
      if (done_i.valid && (done_i.kind == AU_LR) && (done_i.thread == ThreadW'(t))) begin
        resv_d[t].valid = done_i.set_resv;
        resv_d[t].line  = done_i.line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_d;
    end
  end

  // Protect the open window, else a window opening in A1 or A2
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      protect[t] = '0;
      for (int unsigned s = 0; s < AtomicStages; s++) begin
        if (opening_i[s].valid && (opening_i[s].thread == ThreadW'(t))) begin
          protect[t].valid = 1'b1;
          protect[t].line  = opening_i[s].line;
          protect[t].way   = opening_i[s].way;
        end
      end
      if (window_q[t].valid) begin
        protect[t].valid = 1'b1;
        protect[t].line  = window_q[t].line;
        protect[t].way   = window_q[t].way;
      end
    end
  end

  assign protect_o = protect;

  // Open, count down and close each window
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      logic next_request;
      logic own_sc_done;
      logic timeout;
      logic reopen;
      next_request = cp_au_req_i.valid && (cp_au_req_i.thread == ThreadW'(t))
                  && (cp_au_req_i.op != OP_SC) && (cp_au_req_i.op != OP_FENCE);
      own_sc_done  = done_i.valid && (done_i.kind == AU_SC) && (done_i.thread == ThreadW'(t));
      timeout      = (window_q[t].count <= WindowCountW'(1)) && !sc_busy_i[t];
      // A request accepted in the LR's own answer cycle has passed it as well
      reopen       = done_i.valid && done_i.open && done_i.set_resv
                  && (done_i.thread == ThreadW'(t)) && (cfg_au_i.lrsc_window != '0)
                  && !next_request;

      window_d[t] = window_q[t];
      if (!sc_busy_i[t] && (window_q[t].count != '0)) begin
        window_d[t].count = window_q[t].count - WindowCountW'(1);
      end
      if (next_request || own_sc_done || timeout || resv_clear[t]) begin
        window_d[t].valid = 1'b0;
      end
      if (entry_open_i && (entry_thread_i == ThreadW'(t))) begin
        window_d[t].valid = 1'b0;
      end
      // A later LR of the thread takes the reservation to another line, or ends it
      if (done_i.valid && (done_i.kind == AU_LR) && (done_i.thread == ThreadW'(t))
          && ((done_i.line != window_q[t].line) || !done_i.set_resv)) begin
        window_d[t].valid = 1'b0;
      end
      if (reopen) begin
        window_d[t].valid = 1'b1;
        window_d[t].line  = done_i.line;
        window_d[t].way   = done_i.way;
        window_d[t].count = cfg_au_i.lrsc_window;
      end
      window_enable[t] = window_q[t].valid || reopen;
      window_open[t]   = reopen;
    end
  end

  for (genvar t = 0; t < ThreadsPerCore; t++) begin : gen_window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        window_q[t] <= '0;
      end else if (window_enable[t]) begin
        window_q[t] <= window_d[t];
      end
    end
  end

  // Record kills and replays caused by a window, and drop them as their requests complete
  always_comb begin
    for (int unsigned u = 0; u < ThreadsPerCore; u++) begin
      logic kill_here;
      logic [ThreadsPerCore-1:0] replay_here;
      logic [ThreadsPerCore-1:0] write_done;
      kill_here   = sp_au_kill_i.valid && protect[u].valid && (sp_au_kill_i.line == protect[u].line);
      replay_here = '0;
      write_done  = '0;
      for (int unsigned w = 0; w < ThreadsPerCore; w++) begin
        replay_here[w] = tp_au_replay_i.valid && (tp_au_replay_i.thread == ThreadW'(w))
                      && protect[u].valid && (tp_au_replay_i.line == protect[u].line);
        write_done[w] = (tp_au_write_i.valid && (tp_au_write_i.thread == ThreadW'(w))
                         && (tp_au_write_i.line == block_q[u].line))
                     || (mf_au_write_i.valid && (mf_au_write_i.thread == ThreadW'(w))
                         && (mf_au_write_i.line == block_q[u].line))
                     || (done_write_i.valid && (done_write_i.thread == ThreadW'(w))
                         && (done_write_i.line == block_q[u].line));
      end

      // Drop the whole block at another agent's commit on the line, and a replay bit when its
      // request ends
      block_d[u]        = block_q[u];
      block_d[u].replay = block_q[u].replay & ~write_done;
      if (line_hits(sp_au_commit_i, block_q[u].line)) begin
        block_d[u].kill   = 1'b0;
        block_d[u].replay = '0;
      end
      if (kill_here || (replay_here != '0)) begin
        block_d[u].line   = protect[u].line;
        block_d[u].kill   = block_d[u].kill || kill_here;
        block_d[u].replay = block_d[u].replay | replay_here;
        if (!block_valid[u]) begin
          block_d[u].kill   = kill_here;
          block_d[u].replay = replay_here;
        end
      end
      block_new[u]    = kill_here || (replay_here != '0);
      block_enable[u] = block_valid[u] || block_new[u];
    end
  end

  for (genvar u = 0; u < ThreadsPerCore; u++) begin : gen_block
    assign block_valid[u]  = block_q[u].kill || (block_q[u].replay != '0);
    assign block_replay[u] = block_q[u].replay;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        block_q[u] <= '0;
      end else if (block_enable[u]) begin
        block_q[u] <= block_d[u];
      end
    end
  end

  always_comb begin
    for (int unsigned u = 0; u < ThreadsPerCore; u++) begin
      block_o[u].valid = block_valid[u];
      block_o[u].line  = block_q[u].line;
    end
  end

  assign resv_o = resv_q;

  // Check an atomic entering A1. A thread whose window left a block opens no window anywhere
  // until the block clears, so one block per thread is enough. A kill or replay in this cycle
  // counts already, because its block is registered only at the edge. That includes one on the
  // thread's old window, which the entry closes while the block lands on the old line.
  always_comb begin
    entry_resv_o = resv_q[entry_thread_i].valid && (resv_q[entry_thread_i].line == entry_line_i)
                && !resv_clear[entry_thread_i];
    entry_open_ok_o = (cfg_au_i.lrsc_window != '0) && !lr_passed_i[entry_thread_i]
                   && !block_valid[entry_thread_i]
                   && !block_new[entry_thread_i]
                   && !line_hits(sp_au_kill_i, entry_line_i)
                   && !(tp_au_replay_i.valid && (tp_au_replay_i.line == entry_line_i));
    for (int unsigned u = 0; u < ThreadsPerCore; u++) begin
      if (block_valid[u] && (block_q[u].line == entry_line_i)) begin
        entry_open_ok_o = 1'b0;
      end
      if ((ThreadW'(u) != entry_thread_i) && protect[u].valid
          && (protect[u].line == entry_line_i)) begin
        entry_open_ok_o = 1'b0;
      end
    end
    for (int unsigned s = 0; s < AtomicStages; s++) begin
      if (opening_i[s].valid && (opening_i[s].thread == entry_thread_i)) begin
        entry_open_ok_o = 1'b0;
      end
    end
  end

  // Answer the S2 lookup
  always_comb begin
    au_tp_lookup_s2_o.resv = resv_q[tp_au_lookup_s2_i.thread].valid
                          && (resv_q[tp_au_lookup_s2_i.thread].line == tp_au_lookup_s2_i.line);
    au_tp_lookup_s2_o.other_window = 1'b0;
    for (int unsigned u = 0; u < ThreadsPerCore; u++) begin
      if ((ThreadW'(u) != tp_au_lookup_s2_i.thread) && protect[u].valid
          && (protect[u].line == tp_au_lookup_s2_i.line)) begin
        au_tp_lookup_s2_o.other_window = 1'b1;
      end
    end
  end

endmodule
