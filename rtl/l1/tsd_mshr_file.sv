// L1 miss status holding registers

module tsd_mshr_file
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_atomics_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Pipeline lookup and allocation
    input  logic                          tp_h4_lookup_valid_s1_i,
    input  logic         [ LineAddrW-1:0] tp_h4_lookup_line_s1_i,
    // Every pass kind is offered the same merges, so the pass kind is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                          tp_h4_lookup_store_s1_i = 1'b0,
    /* verilator lint_on UNUSEDSIGNAL */
    output l1_lookup_t                    mf_tp_lookup_s1_o,
    input  l1_alloc_t                     tp_mf_alloc_s2_i,
    output logic                          mf_tp_alloc_ready_o,
    output l1_state_wr_t                  mf_tp_state_wr_o,
    output l1_install_t                   mf_tp_install_o,
    output l1_mshr_line_t [Mshrs-1:0]     mf_tp_cbo_line_o,
    output logic          [Mshrs-1:0]     mf_tp_notice_bcast_o,
    input  l1_pend_wr_t  [PendWrites-1:0] tp_h4_pend_wr_i,

    // Target service
    output logic              mf_cp_rsp_valid_o,
    output core_rsp_t         mf_cp_rsp_o,
    input  logic              cp_mf_rsp_ready_i,
    output logic              mf_tp_rsp_urgent_o,
    output l1_sb_done_t       mf_sb_done_o,
    output l1_wake_t          mf_l1_wake_o,
    output perf_event_t [1:0] mf_perf_o,
    output err_event_t        mf_regs_err_o,
    output logic              mf_mt_done_o,

    // Atomic targets, run in the atomics unit on the line buffer's word
    output au_op_t        mf_au_op_o,
    input  logic          au_mf_ready_i = 1'b1,
    input  au_mf_result_t au_mf_result_a2_i = '0,
    output au_write_t     mf_au_write_o,
    output au_lr_end_t    mf_au_lr_end_o,

    // Bus broadcasts
    input logic        bus_l1_grant_i,
    input bus_snoop_t  bus_l1_snoop_i,
    input bus_commit_t bus_l1_commit_i,
    input bus_beat_t   bus_l1_beat_i,
    input bus_cmpl_t   bus_l1_cmpl_i = '0,

    // Snoop pipeline
    input  bus_snoop_t  sp_h4_snoop_s1_i,
    output mshr_snoop_t mf_sp_match_s1_o,

    // Bus requests and victim copy-outs
    output entry_req_t [    Mshrs-1:0] mf_h4_req_o,
    input  copy_pend_t [WbEntries-1:0] wb_mf_copy_pend_i,

    // Data array side ports
    output da_side_req_t [Banks-1:0] mf_h4_side_req_o,
    input  logic         [Banks-1:0] h4_mf_side_gnt_i,
    // The corrected flag of a side read is logged by the data array
    /* verilator lint_off UNUSEDSIGNAL */
    input  da_side_rsp_t [Banks-1:0] da_h4_side_rsp_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned PosW = $clog2(MshrTargets);
  localparam int unsigned CountW = PosW + 1;

  // Entries, targets and line buffers
  mshr_entry_t  [     Mshrs-1:0]                                entry;
  logic         [     Mshrs-1:0]                                kill_s1;
  logic         [     Mshrs-1:0]                                shared_s1;
  logic         [     Mshrs-1:0]                                beat_we;
  logic         [     Mshrs-1:0]                                all_loads;
  logic         [     Mshrs-1:0][         Banks-1:0]            rd_gnt;
  logic         [     Mshrs-1:0][         Banks-1:0]            rd_done;
  logic         [     Mshrs-1:0][         Banks-1:0]            wr_gnt;
  logic         [     Mshrs-1:0]                                serve_done;
  logic         [     Mshrs-1:0]                                free;
  logic         [     Mshrs-1:0]                                alloc;
  logic         [     Mshrs-1:0]                                merge;
  logic         [     Mshrs-1:0]                                merge_ok;
  logic         [     Mshrs-1:0]                                notice_clear;
  logic         [     Mshrs-1:0][ThreadsPerCore-1:0]            load_threads;
  logic         [     Mshrs-1:0]                                rearm;

  mshr_target_t [     Mshrs-1:0][   MshrTargets-1:0]            target_q;
  logic         [     Mshrs-1:0][        CountW-1:0]            count_q;
  logic         [     Mshrs-1:0]                                stored_q;
  logic         [     Mshrs-1:0][          PosW-1:0]            base_q;
  logic         [     Mshrs-1:0]                                chain_q;
  logic         [     Mshrs-1:0][  WordsPerLine-1:0][WordW-1:0] lb_q;
  logic         [     Mshrs-1:0][  WordsPerLine-1:0]            lb_poison_q;

  // Lookup of the S1 pass against a merge in S2
  logic [         Mshrs-1:0] lookup_hit;
  logic [         Mshrs-1:0] notice_hit;
  logic [ThreadsPerCore-1:0] s2_load_thread;
  logic                      s2_merge_here;
  logic                      s2_merge_last;

  // Allocation
  logic                                                         alloc_ready_q;
  logic         [     MshrW-1:0]                                alloc_idx_q;
  logic                                                         alloc_now;
  logic         [     Mshrs-1:0]                                live_next;

  // Service engine
  logic         [     Mshrs-1:0]                                serve_cand;
  logic         [     Mshrs-1:0]                                serve_pick;
  logic         [     MshrW-1:0]                                serve_pick_idx;
  logic                                                         srv_valid_q;
  logic         [     MshrW-1:0]                                srv_idx_q;
  logic         [      PosW-1:0]                                srv_pos_q;
  logic                                                         srv_load;
  logic                                                         srv_err;
  logic         [ LineAddrW-1:0]                                srv_line;
  mshr_target_t                                                 srv_target;
  mshr_target_t                                                 srv_target_q;
  logic         [     WordW-1:0]                                srv_word;
  logic                                                         srv_poison;
  logic                                                         srv_store;
  logic                                                         srv_unique;
  logic                                                         srv_au_go;
  logic                                                         srv_maint;
  logic                                                         srv_atomic;
  logic                                                         srv_zero;
  logic         [     Mshrs-1:0]                                zero_fill;
  logic                                                         srv_au_sent_q;
  logic                                                         srv_step;
  logic                                                         srv_last;
  logic                                                         srv_merge;
  logic                                                         srv_chain;
  logic         [     WordW-1:0]                                merge_word;

  assign alloc_now = tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge && alloc_ready_q;

  // Entry control
  for (genvar i = 0; i < Mshrs; i++) begin : gen_entry
    assign alloc[i] = alloc_now && (alloc_idx_q == MshrW'(i));
    assign merge[i] = tp_mf_alloc_s2_i.valid && tp_mf_alloc_s2_i.merge &&
                      (tp_mf_alloc_s2_i.mshr_idx == MshrW'(i));
    assign notice_clear[i] = alloc_now && tp_mf_alloc_s2_i.notice_clear[i];

    tsd_mshr_entry #(
        .AgentId(AgentId),
        .Index  (i)
    ) u_entry (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .alloc_i         (alloc[i]),
        .alloc_req_i     (tp_mf_alloc_s2_i),
        .all_loads_i     (all_loads[i]),
        .merge_i         (merge[i]),
        .notice_clear_i  (notice_clear[i]),
        .bus_l1_grant_i  (bus_l1_grant_i),
        .bus_l1_snoop_i  (bus_l1_snoop_i),
        .bus_l1_commit_i (bus_l1_commit_i),
        .bus_l1_beat_i   (bus_l1_beat_i),
        .sp_h4_snoop_s1_i(sp_h4_snoop_s1_i),
        .bus_l1_cmpl_i   (bus_l1_cmpl_i),
        .rd_gnt_i        (rd_gnt[i]),
        .rd_done_i       (rd_done[i]),
        .wr_gnt_i        (wr_gnt[i]),
        .serve_done_i    (serve_done[i]),
        .free_i          (free[i]),
        .rearm_i         (rearm[i]),
        .entry_o         (entry[i]),
        .req_o           (mf_h4_req_o[i]),
        .kill_s1_o       (kill_s1[i]),
        .shared_s1_o     (shared_s1[i]),
        .beat_we_o       (beat_we[i])
    );

    // Snarf only for reads
    always_comb begin
      all_loads[i] = 1'b1;
      for (int t = 0; t < MshrTargets; t++) begin
        if ((CountW'(t) < count_q[i]) && (target_q[i][t].kind != TGT_LOAD)) begin
          all_loads[i] = 1'b0;
        end
      end
    end
  end

  assign mf_sp_match_s1_o.kill   = kill_s1 != '0;
  assign mf_sp_match_s1_o.shared = shared_s1 != '0;

  // Offer a merge that will still be taken in S2. A store that meets a granted or snarfing
  // ReadShared merges too, and waits for the Upgrade behind it.
  for (genvar i = 0; i < Mshrs; i++) begin : gen_merge_ok
    logic room;
    logic early;

    assign room  = count_q[i] < CountW'(MshrTargets);
    assign early = (entry[i].phase == MPH_WAIT) || (entry[i].phase == MPH_BCAST) ||
                   (entry[i].phase == MPH_ORDERED) || (entry[i].phase == MPH_SNARF);
    assign merge_ok[i] = room && early && (entry[i].req != MREQ_ZERO) && !req_is_cbo(entry[i].req);
  end

  // Find the threads with a load target still to serve. A younger load of such a thread must not
  // hit the array ahead of it.
  for (genvar i = 0; i < Mshrs; i++) begin : gen_load_threads
    always_comb begin
      load_threads[i] = '0;
      for (int t = 0; t < MshrTargets; t++) begin
        if ((PosW'(t) >= base_q[i]) && (CountW'(t) < count_q[i]) &&
            (target_q[i][t].kind == TGT_LOAD)) begin
          load_threads[i][target_q[i][t].thread] = 1'b1;
        end
      end
    end
  end

  // Find whether the S2 pass names the entry that S1 hits, and the slot and thread it would take
  for (genvar i = 0; i < Mshrs; i++) begin : gen_lookup_hit
    assign lookup_hit[i] = entry[i].valid && (entry[i].line == tp_h4_lookup_line_s1_i);
  end

  // Find the entries that carry the S1 line as their notice, with this cycle's allocation and
  // clears. A miss on such a line must not take it back before the notice commits.
  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      notice_hit[i] = tp_h4_lookup_valid_s1_i && entry[i].valid && entry[i].notice_valid &&
                      (entry[i].notice_line == tp_h4_lookup_line_s1_i) && !notice_clear[i];
    end
    if (alloc_now && tp_mf_alloc_s2_i.notice_valid &&
        (tp_mf_alloc_s2_i.notice_line == tp_h4_lookup_line_s1_i)) begin
      notice_hit[alloc_idx_q] = tp_h4_lookup_valid_s1_i;
    end
  end

  // Report the entries whose notice is on the bus between grant and commit
  for (genvar i = 0; i < Mshrs; i++) begin : gen_notice_bcast
    assign mf_tp_notice_bcast_o[i] = entry[i].valid && entry[i].notice_valid &&
                                     (entry[i].phase == MPH_BCAST);
  end

  always_comb begin
    s2_load_thread = '0;
    if (tp_mf_alloc_s2_i.target.kind == TGT_LOAD) begin
      s2_load_thread[tp_mf_alloc_s2_i.target.thread] = 1'b1;
    end
  end

  assign s2_merge_here = lookup_hit[tp_mf_alloc_s2_i.mshr_idx];
  assign s2_merge_last = count_q[tp_mf_alloc_s2_i.mshr_idx] == CountW'(MshrTargets - 1);

  // Report the lines of CBOs. The pipeline holds the line of a CBO in S2 itself, to keep this
  // cycle's allocation off its victim choice.
  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      mf_tp_cbo_line_o[i].valid = entry[i].valid && req_is_cbo(entry[i].req);
      mf_tp_cbo_line_o[i].line  = entry[i].line;
    end
  end

  // Look up the pass in S1, with the allocation of this cycle. A CBO in the window is not
  // reported as broadcasting, because its commit changes this cache's own copy of the line.
  always_comb begin
    mf_tp_lookup_s1_o = '0;
    mf_tp_lookup_s1_o.notice_hit = notice_hit;
    for (int i = 0; i < Mshrs; i++) begin
      if (lookup_hit[i]) begin
        mf_tp_lookup_s1_o.mshr_hit = tp_h4_lookup_valid_s1_i;
        mf_tp_lookup_s1_o.mshr_idx = MshrW'(i);
        mf_tp_lookup_s1_o.mshr_merge_ok = tp_h4_lookup_valid_s1_i && merge_ok[i];
        mf_tp_lookup_s1_o.mshr_committed = (entry[i].phase == MPH_ORDERED) ||
                                           (entry[i].phase == MPH_SNARF) ||
                                           (entry[i].phase == MPH_SERVE) ||
                                           (entry[i].phase == MPH_INSTALL);
        mf_tp_lookup_s1_o.mshr_load_threads = load_threads[i];
        mf_tp_lookup_s1_o.mshr_bcast = (entry[i].phase == MPH_BCAST) && !req_is_cbo(entry[i].req);
      end
    end

    // Count a merge of this cycle's S2 pass into the entry. The merge is qualified last, because
    // the S2 decision arrives late, and a dead pass left in S2 must not count.
    if (tp_mf_alloc_s2_i.valid && tp_mf_alloc_s2_i.merge && s2_merge_here) begin
      mf_tp_lookup_s1_o.mshr_load_threads = mf_tp_lookup_s1_o.mshr_load_threads | s2_load_thread;
      if (s2_merge_last) begin
        mf_tp_lookup_s1_o.mshr_merge_ok = 1'b0;
      end
    end

    if (alloc_now && (tp_mf_alloc_s2_i.line == tp_h4_lookup_line_s1_i)) begin
      mf_tp_lookup_s1_o.mshr_hit = tp_h4_lookup_valid_s1_i;
      mf_tp_lookup_s1_o.mshr_idx = alloc_idx_q;
      mf_tp_lookup_s1_o.mshr_merge_ok = tp_h4_lookup_valid_s1_i
                                      && (tp_mf_alloc_s2_i.req != MREQ_ZERO)
                                      && !req_is_cbo(tp_mf_alloc_s2_i.req);
      mf_tp_lookup_s1_o.mshr_committed = 1'b0;
      mf_tp_lookup_s1_o.mshr_bcast = 1'b0;
      mf_tp_lookup_s1_o.mshr_load_threads = s2_load_thread;
    end
  end

  // Offer a free entry for the next cycle
  for (genvar i = 0; i < Mshrs; i++) begin : gen_live
    assign live_next[i] = (entry[i].valid && !(free[i] && !rearm[i])) || alloc[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ready_q <= 1'b0;
      alloc_idx_q   <= '0;
    end else begin
      alloc_ready_q <= live_next != '1;
      for (int i = Mshrs - 1; i >= 0; i--) begin
        if (!live_next[i]) begin
          alloc_idx_q <= MshrW'(i);
        end
      end
    end
  end

  assign mf_tp_alloc_ready_o = alloc_ready_q;

  // Keep the targets in arrival order, and where service stopped for an Upgrade
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      stored_q <= '0;
      base_q   <= '0;
      chain_q  <= '0;
    end else begin
      for (int i = 0; i < Mshrs; i++) begin
        if (alloc[i]) begin
          count_q[i]  <= CountW'(1);
          stored_q[i] <= 1'b0;
          base_q[i]   <= '0;
          chain_q[i]  <= 1'b0;
        end else begin
          if (srv_chain && (srv_idx_q == MshrW'(i))) begin
            base_q[i]  <= srv_pos_q;
            chain_q[i] <= 1'b1;
          end
          if (rearm[i]) begin
            chain_q[i] <= 1'b0;
          end
          if (merge[i] && (count_q[i] != CountW'(MshrTargets))) begin
            count_q[i] <= count_q[i] + CountW'(1);
          end
          if ((srv_merge || (au_mf_result_a2_i.valid && au_mf_result_a2_i.write))
              && (srv_idx_q == MshrW'(i))) begin
            stored_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Mshrs; i++) begin
      for (int t = 0; t < MshrTargets; t++) begin
        if (alloc[i]) begin
          target_q[i][t] <= (t == 0) ? tp_mf_alloc_s2_i.target : '0;
        end else if (merge[i] && (count_q[i] == CountW'(t))) begin
          target_q[i][t] <= tp_mf_alloc_s2_i.target;
        end
      end
    end
  end

  // Fill the line buffers from beats, array reads and store merges
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Mshrs; i++) begin
      if (beat_we[i]) begin
        for (int w = 0; w < BeatWords; w++) begin
          lb_q[i][{bus_l1_beat_i.beat, 2'(w)}]        <= bus_l1_beat_i.data[w*WordW+:WordW];
          lb_poison_q[i][{bus_l1_beat_i.beat, 2'(w)}] <= bus_l1_beat_i.poison[w];
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (rd_done[i][b]) begin
          for (int w = 0; w < BeatWords; w++) begin
            lb_q[i][{1'(b), 2'(w)}]        <= da_h4_side_rsp_i[b].data[w*WordW+:WordW];
            lb_poison_q[i][{1'(b), 2'(w)}] <= da_h4_side_rsp_i[b].poison[w];
          end
        end
      end
      if (zero_fill[i]) begin
        lb_q[i]        <= '0;
        lb_poison_q[i] <= '0;
      end
      if (srv_merge && (srv_idx_q == MshrW'(i))) begin
        lb_q[i][srv_target.word] <= merge_word;
        if (srv_target.be == '1) begin
          lb_poison_q[i][srv_target.word] <= 1'b0;
        end
      end
      if (au_mf_result_a2_i.valid && au_mf_result_a2_i.write && (srv_idx_q == MshrW'(i))) begin
        lb_q[i][au_mf_result_a2_i.word]        <= au_mf_result_a2_i.data;
        lb_poison_q[i][au_mf_result_a2_i.word] <= au_mf_result_a2_i.poison;
      end
    end
  end

  // Pick the next entry whose data is in
  for (genvar i = 0; i < Mshrs; i++) begin : gen_serve_cand
    assign serve_cand[i] = entry[i].valid && (entry[i].phase == MPH_SERVE) &&
                           !(srv_valid_q && (srv_idx_q == MshrW'(i)));
  end

  tsd_rr_arb #(
      .N(Mshrs)
  ) u_serve_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (serve_cand),
      .prio_i  ('0),
      .gnt_o   (serve_pick),
      .accept_i(srv_load)
  );

  always_comb begin
    serve_pick_idx = '0;
    for (int i = 0; i < Mshrs; i++) begin
      if (serve_pick[i]) begin
        serve_pick_idx = MshrW'(i);
      end
    end
  end

  // Serve one target a cycle. The memory port logs the error of a fill, the MSHR only the stores
  // it drops.
  assign srv_err = entry[srv_idx_q].err;
  assign srv_line = entry[srv_idx_q].line;
  assign srv_target = srv_target_q;
  assign srv_word = lb_q[srv_idx_q][srv_target.word];
  assign srv_poison = lb_poison_q[srv_idx_q][srv_target.word];
  assign srv_store = srv_target.kind == TGT_STORE;
  assign srv_maint = srv_target.kind == TGT_MAINT;
  assign srv_atomic = !srv_err && ((srv_target.kind == TGT_AMO) || (srv_target.kind == TGT_LR)
                                   || (srv_target.kind == TGT_SC));
  assign srv_step   = srv_valid_q && !srv_chain
                   && (srv_atomic ? (srv_au_sent_q && au_mf_result_a2_i.valid)
                                  : (srv_store || srv_maint || cp_mf_rsp_ready_i));
  assign srv_last = CountW'(srv_pos_q) == (count_q[srv_idx_q] - CountW'(1));
  assign srv_merge = srv_step && srv_store && !srv_err;
  assign srv_load = !srv_valid_q || (srv_step && srv_last) || srv_chain;

  // Stop at a store or atomic that a shared ReadShared fill cannot take; the line installs in
  // UPG_S and the entry goes on as an Upgrade for the rest
  assign srv_unique = srv_target.kind inside {TGT_STORE, TGT_AMO, TGT_LR, TGT_SC};
  assign srv_chain  = srv_valid_q && srv_unique && !srv_err &&
                      (entry[srv_idx_q].req == MREQ_SHARED) && entry[srv_idx_q].shared;

  // Keep a chained atomic away from the atomics unit until the Upgrade brings the line
  assign srv_au_go = srv_atomic && !srv_chain;

  always_comb begin
    for (int k = 0; k < ByteEnW; k++) begin
      merge_word[k*8+:8] = srv_target.be[k] ? srv_target.data[k*8+:8] : srv_word[k*8+:8];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      srv_valid_q <= 1'b0;
      srv_idx_q   <= '0;
      srv_pos_q   <= '0;
    end else if (srv_load) begin
      srv_valid_q <= serve_cand != '0;
      srv_idx_q   <= serve_pick_idx;
      srv_pos_q   <= base_q[serve_pick_idx];
    end else if (srv_step) begin
      srv_pos_q <= srv_pos_q + 1'b1;
    end
  end

  // Hold the target in service in a register, loaded with the first target to serve of the
  // picked entry or with the next one, so the target select stays off the paths it feeds. An
  // entry in service takes no merges, so its targets do not change under it.
  always_ff @(posedge clk_i) begin
    if (srv_load) begin
      srv_target_q <= target_q[serve_pick_idx][base_q[serve_pick_idx]];
    end else if (srv_step) begin
      srv_target_q <= target_q[srv_idx_q][srv_pos_q+1'b1];
    end
  end

  // Hand atomic targets to the atomics unit and zero MakeUnique line buffers
  tsd_mshr_atomic u_atomic (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_i      (entry),
      .srv_valid_i  (srv_valid_q),
      .srv_atomic_i (srv_au_go),
      .srv_step_i   (srv_step),
      .srv_merge_i  (srv_merge),
      .srv_target_i (srv_target),
      .srv_idx_i    (srv_idx_q),
      .srv_word_i   (srv_word),
      .srv_poison_i (srv_poison),
      .au_mf_ready_i(au_mf_ready_i),
      .srv_au_sent_o(srv_au_sent_q),
      .srv_zero_o   (srv_zero),
      .zero_fill_o  (zero_fill),
      .mf_au_op_o   (mf_au_op_o),
      .mf_au_write_o(mf_au_write_o),
      .mf_au_lr_end_o(mf_au_lr_end_o)
  );

  for (genvar i = 0; i < Mshrs; i++) begin : gen_serve_done
    assign serve_done[i] = ((srv_step && srv_last) || srv_chain) && (srv_idx_q == MshrW'(i));
  end

  // Answer the target in service and report it
  tsd_mshr_respond #(
      .AgentId(AgentId)
  ) u_respond (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .srv_valid_i       (srv_valid_q),
      .srv_idx_i         (srv_idx_q),
      .srv_line_i        (srv_line),
      .srv_target_i      (srv_target),
      .srv_word_i        (srv_word),
      .srv_poison_i      (srv_poison),
      .srv_err_i         (srv_err),
      .srv_store_i       (srv_store),
      .srv_atomic_i      (srv_atomic),
      .srv_maint_i       (srv_maint),
      .srv_zero_i        (srv_zero),
      .srv_step_i        (srv_step),
      .srv_merge_i       (srv_merge),
      .cp_mf_rsp_ready_i (cp_mf_rsp_ready_i),
      .mf_cp_rsp_valid_o (mf_cp_rsp_valid_o),
      .mf_cp_rsp_o       (mf_cp_rsp_o),
      .mf_sb_done_o      (mf_sb_done_o),
      .mf_perf_o         (mf_perf_o),
      .mf_regs_err_o     (mf_regs_err_o),
      .mf_tp_rsp_urgent_o(mf_tp_rsp_urgent_o)
  );

  // Tell the maintenance walker that its CBO has finished
  assign mf_mt_done_o = srv_step && srv_maint;

  // Write the line buffers into the array and install the final state
  tsd_mshr_install u_install (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_i          (entry),
      .lb_i             (lb_q),
      .lb_poison_i      (lb_poison_q),
      .chain_i          (chain_q),
      .stored_i         (stored_q),
      .zero_fill_i      (zero_fill),
      .tp_h4_pend_wr_i  (tp_h4_pend_wr_i),
      .wb_mf_copy_pend_i(wb_mf_copy_pend_i),
      .mf_h4_side_req_o (mf_h4_side_req_o),
      .h4_mf_side_gnt_i (h4_mf_side_gnt_i),
      .wr_gnt_o         (wr_gnt),
      .rd_gnt_o         (rd_gnt),
      .rd_done_o        (rd_done),
      .free_o           (free),
      .rearm_o          (rearm),
      .mf_tp_state_wr_o (mf_tp_state_wr_o),
      .mf_tp_install_o  (mf_tp_install_o),
      .mf_l1_wake_o     (mf_l1_wake_o)
  );

endmodule
