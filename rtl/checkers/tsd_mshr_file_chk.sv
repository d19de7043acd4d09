// MSHR file checker

module tsd_mshr_file_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_atomics_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  // A checker reads only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                                        clk_i,
  input logic                                        rst_ni,
  input l1_lookup_t                                  mf_tp_lookup_s1_o,
  input logic                                        tp_h4_lookup_store_s1_i,
  input l1_alloc_t                                   tp_mf_alloc_s2_i,
  input logic                                        mf_tp_alloc_ready_o,
  input logic                                        mf_cp_rsp_valid_o,
  input logic                                        cp_mf_rsp_ready_i,
  input bus_beat_t                                   bus_l1_beat_i,
  input bus_snoop_t                                  sp_h4_snoop_s1_i,
  input mshr_snoop_t                                 mf_sp_match_s1_o,
  input copy_pend_t   [WbEntries-1:0]                wb_mf_copy_pend_i,
  input da_side_req_t [Banks-1:0]                    mf_h4_side_req_o,
  input mshr_entry_t  [Mshrs-1:0]                    entry_i,
  input logic         [Mshrs-1:0]                    alloc_i,
  input logic         [Mshrs-1:0]                    free_i,
  input logic         [Mshrs-1:0]                    rearm_i,
  input logic         [Mshrs-1:0][$clog2(MshrTargets):0] count_i,
  input logic         [Mshrs-1:0][$clog2(MshrTargets)-1:0] base_i,
  input mshr_target_t [Mshrs-1:0][MshrTargets-1:0]   target_i,
  input logic                                        srv_valid_i,
  input logic                                        inst_valid_i,
  input logic         [MshrW-1:0]                    inst_idx_i,
  input line_state_e                                 inst_state_i,
  input logic                                        srv_step_i,
  input logic                                        srv_merge_i,
  input logic         [MshrW-1:0]                    srv_idx_i,
  input logic         [$clog2(MshrTargets)-1:0]      srv_pos_i,
  input au_op_t                                      mf_au_op_o,
  input logic                                        au_mf_ready_i,
  input au_mf_result_t                               au_mf_result_a2_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic [Mshrs-1:0]                   committed;
  logic [Mshrs-1:0][MshrTargets-1:0]  served_q;
  logic                               dup_line;
  logic                               kill_missed;
  logic                               early_beat;
  logic                               fill_over_copy;
  logic                               served_twice;
  logic                               left_unserved;
  logic [Mshrs-1:0]                   unique_held;
  logic                               merge_now;
  logic [MshrW-1:0]                   merge_idx;
  logic                               merge_legal;
  logic                               merge_atomic;
  logic                               merge_turns;
  logic                               au_busy_q;
  logic [Mshrs-1:0][ThreadsPerCore-1:0] held_threads;
  logic [ThreadsPerCore-1:0]          added_threads;
  logic                               threads_legal;

  for (genvar i = 0; i < Mshrs; i++) begin : gen_committed
    assign committed[i] = entry_i[i].valid &&
                          ((entry_i[i].phase == MPH_ORDERED) || (entry_i[i].phase == MPH_SNARF) ||
                           (entry_i[i].phase == MPH_SERVE) || (entry_i[i].phase == MPH_INSTALL));
  end

  // Mark each target as it is served
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      for (int i = 0; i < Mshrs; i++) begin
        if (alloc_i[i]) begin
          served_q[i] <= '0;
        end else if (srv_step_i && (srv_idx_i == MshrW'(i))) begin
          served_q[i][srv_pos_i] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    dup_line       = 1'b0;
    kill_missed    = 1'b0;
    early_beat     = 1'b0;
    fill_over_copy = 1'b0;
    served_twice   = srv_step_i && served_q[srv_idx_i][srv_pos_i];
    left_unserved  = 1'b0;
    for (int i = 0; i < Mshrs; i++) begin
      for (int j = i + 1; j < Mshrs; j++) begin
        if (entry_i[i].valid && entry_i[j].valid && (entry_i[i].line == entry_i[j].line)) begin
          dup_line = 1'b1;
        end
      end
      if (committed[i] && sp_h4_snoop_s1_i.valid && (sp_h4_snoop_s1_i.src != AgentId) &&
          (sp_h4_snoop_s1_i.line == entry_i[i].line) && !mf_sp_match_s1_o.kill) begin
        kill_missed = 1'b1;
      end
      if (bus_l1_beat_i.valid && entry_i[i].valid && (entry_i[i].phase == MPH_BCAST) &&
          (bus_l1_beat_i.tid == entry_i[i].tid)) begin
        early_beat = 1'b1;
      end
      if (free_i[i] && !rearm_i[i]) begin
        for (int t = 0; t < MshrTargets; t++) begin
          if ((($clog2(MshrTargets) + 1)'(t) < count_i[i]) && !served_q[i][t]) begin
            left_unserved = 1'b1;
          end
        end
      end
    end
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < WbEntries; e++) begin
        if (mf_h4_side_req_o[b].valid && mf_h4_side_req_o[b].write &&
            wb_mf_copy_pend_i[e].valid && (wb_mf_copy_pend_i[e].set == mf_h4_side_req_o[b].set) &&
            (wb_mf_copy_pend_i[e].way == mf_h4_side_req_o[b].way)) begin
          fill_over_copy = 1'b1;
        end
      end
    end
  end

  // Find entries that hold a store or atomic target
  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      unique_held[i] = 1'b0;
      for (int t = 0; t < MshrTargets; t++) begin
        if ((($clog2(MshrTargets) + 1)'(t) < count_i[i]) &&
            (target_i[i][t].kind inside {TGT_STORE, TGT_AMO, TGT_LR, TGT_SC})) begin
          unique_held[i] = 1'b1;
        end
      end
    end
  end

  // Find the load threads that each entry holds, and those the lookup adds to its entry's
  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      held_threads[i] = '0;
      for (int t = 0; t < MshrTargets; t++) begin
        if (($clog2(MshrTargets)'(t) >= base_i[i]) &&
            (($clog2(MshrTargets) + 1)'(t) < count_i[i]) && (target_i[i][t].kind == TGT_LOAD)) begin
          held_threads[i][target_i[i][t].thread] = 1'b1;
        end
      end
    end
    added_threads = mf_tp_lookup_s1_o.mshr_load_threads &
                    ~held_threads[mf_tp_lookup_s1_o.mshr_idx];
    threads_legal = (added_threads == '0) ||
                    (tp_mf_alloc_s2_i.valid && (tp_mf_alloc_s2_i.target.kind == TGT_LOAD) &&
                     (added_threads == (ThreadsPerCore'(1) << tp_mf_alloc_s2_i.target.thread)));
  end

  // Check a merge against the entry it names
  assign merge_now = tp_mf_alloc_s2_i.valid && tp_mf_alloc_s2_i.merge;
  assign merge_idx = tp_mf_alloc_s2_i.mshr_idx;
  assign merge_atomic = merge_now &&
                        (tp_mf_alloc_s2_i.target.kind inside {TGT_AMO, TGT_LR, TGT_SC});
  assign merge_turns = merge_atomic && (entry_i[merge_idx].req == MREQ_SHARED) &&
                       (entry_i[merge_idx].phase == MPH_WAIT) && !entry_i[merge_idx].snarf_pend;

  always_comb begin
    merge_legal = entry_i[merge_idx].valid &&
                  (entry_i[merge_idx].line == tp_mf_alloc_s2_i.line) &&
                  (count_i[merge_idx] < ($clog2(MshrTargets) + 1)'(MshrTargets)) &&
                  (entry_i[merge_idx].phase != MPH_INSTALL) &&
                  !(srv_valid_i && (srv_idx_i == merge_idx));
  end

  // Track the atomic target handed to the atomics unit until its result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      au_busy_q <= 1'b0;
    end else if (au_mf_result_a2_i.valid) begin
      au_busy_q <= 1'b0;
    end else if (mf_au_op_o.valid && au_mf_ready_i) begin
      au_busy_q <= 1'b1;
    end
  end

  a_alloc_when_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge) |-> mf_tp_alloc_ready_o);

  // A merge follows an S1 lookup of the same line that offered it
  a_merge_offered: assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_now |-> ($past(mf_tp_lookup_s1_o.mshr_hit && mf_tp_lookup_s1_o.mshr_merge_ok) &&
                   ($past(mf_tp_lookup_s1_o.mshr_idx) == merge_idx)));

  a_merge_legal: assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_now |-> merge_legal);

  // The lookup reports a load thread only from its entry's targets or a valid S2 load
  a_load_thread_source: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mf_tp_lookup_s1_o.mshr_hit |-> threads_legal);

  // Atomics merge only into read entries, and turn a ReadShared unique before its grant
  a_atomic_merge_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_atomic |-> (entry_i[merge_idx].req inside {MREQ_SHARED, MREQ_UNIQUE, MREQ_UPGRADE}));

  a_atomic_merge_turns: assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_turns |=> (entry_i[$past(merge_idx)].req == MREQ_UNIQUE));

  // Atomic targets run one at a time, so merged atomics perform in arrival order
  a_one_atomic_target: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(mf_au_op_o.valid && au_mf_ready_i && au_busy_q));

  a_result_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    au_mf_result_a2_i.valid |-> au_busy_q);

  // An atomic target runs only on a line buffer that installs writable
  a_atomic_writable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mf_au_op_o.valid |-> !((entry_i[srv_idx_i].req == MREQ_SHARED) && entry_i[srv_idx_i].shared));

  // An entry that stops for an Upgrade installs UPG_S and stays live with its store or atomic
  a_rearm_upgrade: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (inst_valid_i && rearm_i[inst_idx_i]) |-> (inst_state_i == LS_UPG_S) && unique_held[inst_idx_i]);

  a_no_write_in_s: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (inst_valid_i && (inst_state_i == LS_S)) |-> !unique_held[inst_idx_i]);

  a_rsp_when_ready: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mf_cp_rsp_valid_o |-> cp_mf_rsp_ready_i);

  a_one_entry_per_line: assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_line);

  // Kill every other request to the line from the commit until the install
  a_kill_until_install: assert property (@(posedge clk_i) disable iff (!rst_ni) !kill_missed);

  for (genvar i = 0; i < Mshrs; i++) begin : gen_held
    a_committed_until_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (committed[i] && !free_i[i]) |=> committed[i]);
  end

  a_no_beat_before_commit: assert property (@(posedge clk_i) disable iff (!rst_ni) !early_beat);

  a_fill_after_copy_out: assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_over_copy);

  // Serve each target exactly once, and every target before the entry frees
  a_served_once: assert property (@(posedge clk_i) disable iff (!rst_ni) !served_twice);

  a_all_served: assert property (@(posedge clk_i) disable iff (!rst_ni) !left_unserved);

  // Stores merge only into a line that installs writable
  a_store_writable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    srv_merge_i |-> !((entry_i[srv_idx_i].req == MREQ_SHARED) && entry_i[srv_idx_i].shared));

endmodule
