// L1 core port response side

module tsd_core_port_rsp
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Queues and the request of this cycle
    input  q_entry_t [ThreadsPerCore-1:0][QueueDepth-1:0] cq_cr_queue_i,
    input  logic     [ThreadsPerCore-1:0][QueueDepth-1:0] cq_cr_local_ok_i,
    output logic     [ThreadsPerCore-1:0][QueueDepth-1:0] cr_cq_freed_o,
    input  logic                                          cq_cr_accept_i,
    input  logic                                          cq_cr_direct_ok_i,
    input  logic                                          cq_cr_error_i,
    input  logic     [       ThreadW-1:0]                 cq_cr_thread_i,
    input  logic     [        QueueW-1:0]                 cq_cr_alloc_idx_i,
    input  logic     [       ReqTagW-1:0]                 cq_cr_tag_i,

    // Core response
    output logic      l1_core_rsp_valid_o,
    output core_rsp_t l1_core_rsp_o,

    // Store buffer
    output logic [SbEntries-1:0] cp_sb_release_o,

    // Pipeline, MSHR and atomics answers
    input  tp_cp_rsp_t  tp_cp_rsp_s3_i,
    output logic        cp_tp_rsp_urgent_o,
    input  logic        mf_cp_rsp_valid_i,
    input  core_rsp_t   mf_cp_rsp_i,
    output logic        cp_mf_rsp_ready_o,
    input  logic        mf_tp_rsp_urgent_i,
    // Only the thread and error flag of a completion matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  l1_sb_done_t mf_sb_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  au_rsp_t     au_cp_rsp_a2_i
);

  // Local response chosen a cycle ahead of the port
  typedef struct packed {
    logic               valid;
    logic [ThreadW-1:0] thread;
    logic [QueueW-1:0]  idx;
    logic               clear_sticky;
    logic               release_sb;
    logic [SbW-1:0]     sb_idx;
    core_rsp_t          rsp;
  } local_rsp_t;

  logic       [ThreadsPerCore-1:0]                 sticky_err_q;
  logic       [ThreadsPerCore-1:0]                 sticky_err_d;
  logic       [       ThreadW-1:0]                 local_rr_q;
  logic       [       ThreadW-1:0]                 local_rr_d;
  logic       [      RspWaitW-1:0]                 local_wait_q;
  logic       [      RspWaitW-1:0]                 local_wait_d;
  logic                                            local_any;
  logic       [       ThreadW-1:0]                 local_thread;
  logic       [        QueueW-1:0]                 local_idx;
  logic                                            local_load;
  logic                                            local_direct;
  local_rsp_t                                      local_next;
  local_rsp_t                                      local_q;
  logic                                            local_take;
  logic                                            mf_take;
  logic       [    QueueDepth-1:0]                 mf_match;
  logic       [    QueueDepth-1:0]                 au_match;
  logic                                            rsp_release;
  logic                                            rsp_sticky;
  logic       [ThreadsPerCore-1:0][QueueDepth-1:0] freed;

  // Pick the next local response, rotating over threads and passing over the one already held.
  // Each thread takes its oldest open slot, the one whose older mask holds no other open slot.
  // The older masks come from flops, so the late ready flags of the store-buffer sync checks
  // meet one AND-OR level before the four-way rotation and no chain over the slots.
  always_comb begin
    logic [ThreadsPerCore-1:0][QueueDepth-1:0] slot_open;
    logic [ThreadsPerCore-1:0]                 thread_any;
    logic [ThreadsPerCore-1:0][    QueueW-1:0] thread_idx;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        slot_open[t][i] = cq_cr_local_ok_i[t][i] && !(local_q.valid
            && (local_q.thread == ThreadW'(t)) && (local_q.idx == QueueW'(i)));
      end
      thread_any[t] = |slot_open[t];
      thread_idx[t] = '0;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        if (slot_open[t][i] && !(|(slot_open[t] & cq_cr_queue_i[t][i].older))) begin
          thread_idx[t] = thread_idx[t] | QueueW'(i);
        end
      end
    end

    local_any    = 1'b0;
    local_thread = '0;
    local_idx    = '0;
    for (int k = ThreadsPerCore - 1; k >= 0; k--) begin
      logic [ThreadW-1:0] t;
      t = local_rr_q + ThreadW'(k);
      if (thread_any[t]) begin
        local_any    = 1'b1;
        local_thread = t;
        local_idx    = thread_idx[t];
      end
    end
  end

  // Build its response. Once ready, a local response stays ready, so it can be held here.
  always_comb begin
    q_kind_e kind;
    kind = cq_cr_queue_i[local_thread][local_idx].kind;
    local_next = '0;
    local_next.valid = local_any;
    local_next.thread = local_thread;
    local_next.idx = local_idx;
    local_next.clear_sticky = (kind == Q_FENCE)
                           || ((kind == Q_ACK) && cq_cr_queue_i[local_thread][local_idx].rl);
    local_next.release_sb = (kind == Q_ACK) && cq_cr_queue_i[local_thread][local_idx].sb_held;
    local_next.sb_idx = cq_cr_queue_i[local_thread][local_idx].sb_idx;
    local_next.rsp.thread = local_thread;
    local_next.rsp.tag = cq_cr_queue_i[local_thread][local_idx].tag;
    local_next.rsp.status = RSP_OKAY;
    if (kind == Q_ERR) begin
      local_next.rsp.status = RSP_ERROR;
    end else if (local_next.clear_sticky && sticky_err_q[local_thread]) begin
      local_next.rsp.status = RSP_ERROR;
    end
  end

  assign local_load = !local_q.valid || local_take;
  assign local_rr_d = (local_load && local_any) ? local_thread + ThreadW'(1) : local_rr_q;

  // Take a plain store or a malformed request straight into the slot when nothing waits, so it
  // answers in the cycle after acceptance
  assign local_direct = cq_cr_accept_i && !local_any && cq_cr_direct_ok_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_q <= '0;
    end else if (local_load) begin
      if (local_any) begin
        local_q <= local_next;
      end else begin
        local_q            <= '0;
        local_q.valid      <= local_direct;
        local_q.thread     <= cq_cr_thread_i;
        local_q.idx        <= cq_cr_alloc_idx_i;
        local_q.rsp.thread <= cq_cr_thread_i;
        local_q.rsp.tag    <= cq_cr_tag_i;
        local_q.rsp.status <= cq_cr_error_i ? RSP_ERROR : RSP_OKAY;
      end
    end
  end

  // Share the response port: the atomic write stage or S3 first, which the pipeline keeps apart,
  // then an urgent line-buffer response. Any pass in A2 holds the port, also one that a snoop
  // drops in this cycle, to keep the snoop input out of the MSHR and store-buffer updates.
  assign cp_mf_rsp_ready_o = !tp_cp_rsp_s3_i.valid && !au_cp_rsp_a2_i.staged
                          && (mf_tp_rsp_urgent_i || !local_q.valid);
  assign mf_take = mf_cp_rsp_valid_i && cp_mf_rsp_ready_o;
  assign local_take        = local_q.valid && !tp_cp_rsp_s3_i.valid && !au_cp_rsp_a2_i.staged
                          && !(mf_cp_rsp_valid_i && mf_tp_rsp_urgent_i);

  // Find whether the pipeline, atomic or line-buffer answer belongs to an rl operation, which
  // reports the thread's sticky store error. An aq operation alone leaves it to the next fence
  // or rl operation.
  always_comb begin
    logic [ThreadW-1:0] t;
    t           = '0;
    rsp_release = 1'b0;
    if (au_cp_rsp_a2_i.staged) begin
      t = au_cp_rsp_a2_i.rsp.thread;
      if (au_cp_rsp_a2_i.from_mshr) begin
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          rsp_release = rsp_release || (au_match[i] && cq_cr_queue_i[t][i].rl);
        end
      end else begin
        rsp_release = cq_cr_queue_i[t][au_cp_rsp_a2_i.idx].rl;
      end
    end else if (tp_cp_rsp_s3_i.valid) begin
      rsp_release = cq_cr_queue_i[tp_cp_rsp_s3_i.rsp.thread][tp_cp_rsp_s3_i.idx].rl;
    end else if (mf_take) begin
      t = mf_cp_rsp_i.thread;
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        rsp_release = rsp_release || (mf_match[i] && cq_cr_queue_i[t][i].rl);
      end
    end
  end

  // Select the atomic answer on its staged flag, because a snoop may drop it late in the cycle.
  // The drop then lowers the valid, and clears the fields only at the output, which are zero
  // whenever the valid is low.
  always_comb begin
    l1_core_rsp_valid_o = 1'b0;
    l1_core_rsp_o       = '0;
    rsp_sticky          = 1'b0;
    if (au_cp_rsp_a2_i.staged) begin
      l1_core_rsp_valid_o = au_cp_rsp_a2_i.valid;
      l1_core_rsp_o       = au_cp_rsp_a2_i.rsp;
    end else if (tp_cp_rsp_s3_i.valid) begin
      l1_core_rsp_valid_o = 1'b1;
      l1_core_rsp_o       = tp_cp_rsp_s3_i.rsp;
    end else if (mf_take) begin
      l1_core_rsp_valid_o = 1'b1;
      l1_core_rsp_o       = mf_cp_rsp_i;
    end else if (local_take) begin
      l1_core_rsp_valid_o = 1'b1;
      l1_core_rsp_o       = local_q.rsp;
    end
    if (rsp_release && sticky_err_q[l1_core_rsp_o.thread] && (l1_core_rsp_o.status == RSP_OKAY))
    begin
      rsp_sticky           = 1'b1;
      l1_core_rsp_o.status = RSP_ERROR;
    end
    if (!l1_core_rsp_valid_o) begin
      l1_core_rsp_o = '0;
    end
  end

  // Count cycles a local response loses the port
  always_comb begin
    local_wait_d = '0;
    if (local_q.valid && !local_take) begin
      local_wait_d = (local_wait_q == RspWaitW'(RspUrgentWait)) ? local_wait_q
                                                                : local_wait_q + RspWaitW'(1);
    end
  end

  assign cp_tp_rsp_urgent_o = (local_wait_q == RspWaitW'(RspUrgentWait));

  // Match a line-buffer response to its target entry
  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      mf_match[i] = cq_cr_queue_i[mf_cp_rsp_i.thread][i].valid && (cq_cr_queue_i[mf_cp_rsp_i.thread][i].state == Q_MSHR)
                 && (cq_cr_queue_i[mf_cp_rsp_i.thread][i].tag == mf_cp_rsp_i.tag);
    end
  end

  // Match an atomic answered from an MSHR target to its entry
  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      au_match[i] = cq_cr_queue_i[au_cp_rsp_a2_i.rsp.thread][i].valid
                 && (cq_cr_queue_i[au_cp_rsp_a2_i.rsp.thread][i].state == Q_MSHR)
                 && (cq_cr_queue_i[au_cp_rsp_a2_i.rsp.thread][i].tag == au_cp_rsp_a2_i.rsp.tag);
    end
  end

  // Mark entries that respond this cycle
  always_comb begin
    freed = '0;
    if (au_cp_rsp_a2_i.valid) begin
      if (au_cp_rsp_a2_i.from_mshr) begin
        freed[au_cp_rsp_a2_i.rsp.thread] = au_match;
      end else begin
        freed[au_cp_rsp_a2_i.rsp.thread][au_cp_rsp_a2_i.idx] = 1'b1;
      end
    end
    if (tp_cp_rsp_s3_i.valid) begin
      freed[tp_cp_rsp_s3_i.rsp.thread][tp_cp_rsp_s3_i.idx] = 1'b1;
    end
    if (mf_take) begin
      freed[mf_cp_rsp_i.thread] = freed[mf_cp_rsp_i.thread] | mf_match;
    end
    if (local_take) begin
      freed[local_q.thread][local_q.idx] = 1'b1;
    end
  end

  // Release a sync store and clear the sticky error when its response goes out
  always_comb begin
    cp_sb_release_o = '0;
    sticky_err_d    = sticky_err_q;
    if (local_take && local_q.release_sb) begin
      cp_sb_release_o[local_q.sb_idx] = 1'b1;
    end
    if (local_take && local_q.clear_sticky) begin
      sticky_err_d[local_q.thread] = 1'b0;
    end
    if (rsp_sticky && l1_core_rsp_valid_o) begin
      sticky_err_d[l1_core_rsp_o.thread] = 1'b0;
    end
    if (mf_sb_done_i.valid && mf_sb_done_i.err) begin
      sticky_err_d[mf_sb_done_i.thread] = 1'b1;
    end
  end

  assign cr_cq_freed_o = freed;

  // Register the response state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_err_q <= '0;
      local_rr_q   <= '0;
      local_wait_q <= '0;
    end else begin
      sticky_err_q <= sticky_err_d;
      local_rr_q   <= local_rr_d;
      local_wait_q <= local_wait_d;
    end
  end

endmodule
