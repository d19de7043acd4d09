// L1 bus-side unit testbench

module tb_coh;
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_stim_pkg::*;

  localparam logic [AgentW-1:0] Self  = 4'd2;
  localparam logic [AgentW-1:0] Other = 4'd5;
  localparam int unsigned       Wait  = 40;

  typedef struct {
    int        cyc;
    core_rsp_t rsp;
  } rsp_rec_t;

  typedef struct {
    int        cyc;
    bus_beat_t beat;
  } beat_rec_t;

  typedef struct {
    int           cyc;
    l1_state_wr_t wr;
  } state_rec_t;

  typedef struct {
    int           cyc;
    int           bank;
    da_side_req_t req;
  } side_rec_t;

  logic clk;
  logic rst_n;
  int   cyc;
  int   errors;
  int   passed;
  int   failed;

  // Pipeline side
  logic                          lookup_valid;
  logic         [LineAddrW-1:0]  lookup_line;
  logic                          lookup_store;
  l1_lookup_t                    mf_lookup;
  logic                          wb_lookup_hit;
  l1_alloc_t                     alloc_req;
  logic                          alloc_ready;
  l1_victim_t                    victim_req;
  logic                          victim_ready;
  l1_state_wr_t                  mf_state_wr;
  l1_state_wr_t                  sp_state_wr;
  l1_tag_wr_t                    tag_wr;
  logic         [IndexW-1:0]     state_rd_set;
  line_state_e  [Ways-1:0]       state_rd_row;
  l1_window_t   [SnoopWindow-1:0] window;
  l1_pend_wr_t  [PendWrites-1:0] pend_wr;
  logic         [Banks-1:0]      bank_urgent;
  logic                          rsp_valid;
  core_rsp_t                     rsp;
  logic                          rsp_ready;
  logic                          rsp_urgent;
  l1_sb_done_t                   sb_done;
  l1_wake_t                      mf_wake;
  l1_wake_t                      wb_wake;
  perf_event_t  [1:0]            perf;
  err_event_t                    regs_err;

  // Bus
  bus_req_t                      bus_req;
  logic                          bus_grant;
  bus_snoop_t                    bus_snoop;
  bus_sresp_t                    bus_sresp;
  bus_commit_t                   bus_commit;
  bus_beat_t                     beat_out;
  logic                          beat_ready;
  bus_beat_t                     beat_in;
  bus_cmpl_t                     bus_cmpl;

  // Between the units
  bus_snoop_t                    snoop_s1;
  mshr_snoop_t                   mf_match;
  wb_snoop_t                     wb_match;
  supply_start_t                 supply;
  logic                          supply_busy;
  logic                          supply_done;
  copy_pend_t   [WbEntries-1:0]  copy_pend;
  entry_req_t   [Mshrs-1:0]      mf_req;
  entry_req_t   [WbVictims-1:0]  wb_req;
  bus_beat_t                     wb_beat;
  logic                          wb_beat_ready;
  da_side_req_t [Banks-1:0]      mf_side_req;
  da_side_req_t [Banks-1:0]      wb_side_req;
  logic         [Banks-1:0]      mf_side_gnt;
  logic         [Banks-1:0]      wb_side_gnt;
  da_side_req_t [Banks-1:0]      side_req;
  logic         [Banks-1:0]      side_gnt;
  da_side_rsp_t [Banks-1:0]      side_rsp;

  // Models and schedules
  logic         [Banks-1:0]      side_enable;
  line_state_e                   state_q [Sets][Ways];
  logic         [BeatW-1:0]      array_q [Banks][Sets][Ways];
  l1_state_wr_t                  tb_state_wr;
  bus_snoop_t                    snoop_at [int];
  logic                          force_kill_at [int];
  logic                          cm_shared_at [int];
  logic                          cm_owner_at [int];
  bus_beat_t                     beat_at [int];
  bus_cmpl_t                     cmpl_at [int];
  bus_sresp_t                    resp_at [int];
  l1_window_t   [SnoopWindow-1:0] window_at [int];
  rsp_rec_t                      rsp_log [$];
  beat_rec_t                     beat_log [$];
  state_rec_t                    state_log [$];
  side_rec_t                     side_log [$];
  l1_sb_done_t                   sb_log [$];
  perf_event_t                   perf_log [$];
  err_event_t                    err_log [$];
  l1_wake_t                      wake_log [$];
  int                            urgent_cycles;
  int                            bank_urgent_cycles;

  // Units under test
  tsd_mshr_file #(
    .AgentId(Self)
  ) u_mshr_file (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .tp_h4_lookup_valid_s1_i(lookup_valid),
    .tp_h4_lookup_line_s1_i (lookup_line),
    .tp_h4_lookup_store_s1_i(lookup_store),
    .mf_tp_lookup_s1_o      (mf_lookup),
    .tp_mf_alloc_s2_i       (alloc_req),
    .mf_tp_alloc_ready_o    (alloc_ready),
    .mf_tp_state_wr_o       (mf_state_wr),
    .mf_tp_install_o        (),
    .tp_h4_pend_wr_i        (pend_wr),
    .mf_cp_rsp_valid_o      (rsp_valid),
    .mf_cp_rsp_o            (rsp),
    .cp_mf_rsp_ready_i      (rsp_ready),
    .mf_tp_rsp_urgent_o     (rsp_urgent),
    .mf_sb_done_o           (sb_done),
    .mf_l1_wake_o           (mf_wake),
    .mf_perf_o              (perf),
    .mf_regs_err_o          (regs_err),
    .bus_l1_grant_i         (bus_grant),
    .bus_l1_snoop_i         (bus_snoop),
    .bus_l1_commit_i        (bus_commit),
    .bus_l1_beat_i          (beat_in),
    .sp_h4_snoop_s1_i       (snoop_s1),
    .mf_sp_match_s1_o       (mf_match),
    .mf_h4_req_o            (mf_req),
    .wb_mf_copy_pend_i      (copy_pend),
    .mf_h4_side_req_o       (mf_side_req),
    .h4_mf_side_gnt_i       (mf_side_gnt),
    .da_h4_side_rsp_i       (side_rsp)
  );

  tsd_snoop_pipe #(
    .AgentId(Self)
  ) u_snoop_pipe (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .bus_l1_snoop_i      (bus_snoop),
    .bus_l1_commit_i     (bus_commit),
    .l1_bus_sresp_o      (bus_sresp),
    .tp_sp_tag_wr_i      (tag_wr),
    .sp_tp_state_rd_set_o(state_rd_set),
    .tp_sp_state_rd_row_i(state_rd_row),
    .sp_tp_state_wr_o    (sp_state_wr),
    .sp_tp_window_o      (window),
    .sp_h4_snoop_s1_o    (snoop_s1),
    .mf_sp_match_s1_i    (mf_match),
    .wb_sp_match_s1_i    (wb_match),
    .sp_wb_supply_o      (supply),
    .wb_sp_supply_busy_i (supply_busy),
    .wb_sp_supply_done_i (supply_done)
  );

  tsd_wb_buffer #(
    .AgentId(Self)
  ) u_wb_buffer (
    .clk_i                  (clk),
    .rst_ni                 (rst_n),
    .tp_h4_lookup_valid_s1_i(lookup_valid),
    .tp_h4_lookup_line_s1_i (lookup_line),
    .wb_tp_lookup_hit_s1_o  (wb_lookup_hit),
    .tp_wb_victim_s2_i      (victim_req),
    .wb_tp_victim_ready_o   (victim_ready),
    .wb_l1_wake_o           (wb_wake),
    .tp_h4_pend_wr_i        (pend_wr),
    .bus_l1_grant_i         (bus_grant),
    .bus_l1_snoop_i         (bus_snoop),
    .bus_l1_commit_i        (bus_commit),
    .bus_l1_cmpl_i          (bus_cmpl),
    .sp_h4_snoop_s1_i       (snoop_s1),
    .wb_sp_match_s1_o       (wb_match),
    .sp_wb_supply_i         (supply),
    .wb_sp_supply_busy_o    (supply_busy),
    .wb_sp_supply_done_o    (supply_done),
    .wb_mf_copy_pend_o      (copy_pend),
    .wb_h4_req_o            (wb_req),
    .wb_h4_beat_o           (wb_beat),
    .h4_wb_beat_ready_i     (wb_beat_ready),
    .wb_h4_side_req_o       (wb_side_req),
    .h4_wb_side_gnt_i       (wb_side_gnt),
    .da_h4_side_rsp_i       (side_rsp)
  );

  tsd_l1_bus_port #(
    .AgentId(Self)
  ) u_bus_port (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .mf_h4_req_i        (mf_req),
    .wb_h4_req_i        (wb_req),
    .l1_bus_req_o       (bus_req),
    .bus_l1_grant_i     (bus_grant),
    .bus_l1_snoop_i     (bus_snoop),
    .bus_l1_commit_i    (bus_commit),
    .wb_h4_beat_i       (wb_beat),
    .h4_wb_beat_ready_o (wb_beat_ready),
    .l1_bus_beat_o      (beat_out),
    .bus_l1_beat_ready_i(beat_ready),
    .mf_h4_side_req_i   (mf_side_req),
    .h4_mf_side_gnt_o   (mf_side_gnt),
    .wb_h4_side_req_i   (wb_side_req),
    .h4_wb_side_gnt_o   (wb_side_gnt),
    .h4_da_side_req_o   (side_req),
    .da_h4_side_gnt_i   (side_gnt),
    .h4_tp_bank_urgent_o(bank_urgent)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Line states, with the snoop write last so it wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          state_q[s][w] <= LS_I;
        end
      end
    end else begin
      if (tb_state_wr.valid) begin
        state_q[tb_state_wr.set][tb_state_wr.way] <= tb_state_wr.state;
      end
      if (mf_state_wr.valid) begin
        state_q[mf_state_wr.set][mf_state_wr.way] <= mf_state_wr.state;
      end
      if (sp_state_wr.valid) begin
        state_q[sp_state_wr.set][sp_state_wr.way] <= sp_state_wr.state;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      state_rd_row[w] = state_q[state_rd_set][w];
    end
  end

  // Data array side ports
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      side_gnt[b] = side_req[b].valid && side_enable[b];
    end
  end

  // Tests preload rows directly, so this is a plain always block
  always @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      side_rsp[b] <= '0;
      if (side_gnt[b] && side_req[b].write) begin
        array_q[b][side_req[b].set][side_req[b].way] <= side_req[b].data;
      end else if (side_gnt[b]) begin
        side_rsp[b].valid <= 1'b1;
        side_rsp[b].data  <= array_q[b][side_req[b].set][side_req[b].way];
      end
    end
  end

  // Drive the bus just after each edge: broadcasts, commits at T+4, beats, completions
  always @(posedge clk) begin
    bus_snoop_t s;
    #1;
    cyc = cyc + 1;
    bus_snoop = snoop_at.exists(cyc) ? snoop_at[cyc] : '0;
    bus_grant = bus_snoop.valid && (bus_snoop.src == Self);
    bus_commit = '0;
    if (snoop_at.exists(cyc - 4)) begin
      s                  = snoop_at[cyc - 4];
      bus_commit.valid   = 1'b1;
      bus_commit.killed  = force_kill_at[cyc - 4] ||
                           (resp_at.exists(cyc - 1) && resp_at[cyc - 1].kill);
      bus_commit.tid     = s.tid;
      bus_commit.src     = s.src;
      bus_commit.src_tag = s.src_tag;
      bus_commit.cmd     = s.cmd;
      bus_commit.line    = s.line;
      bus_commit.shared  = cm_shared_at[cyc - 4];
      bus_commit.owner   = cm_owner_at[cyc - 4];
    end
    beat_in  = beat_at.exists(cyc) ? beat_at[cyc] : '0;
    bus_cmpl = cmpl_at.exists(cyc) ? cmpl_at[cyc] : '0;
  end

  // Record the outputs of each cycle
  always @(posedge clk) begin
    #6;
    if (rst_n) begin
      resp_at[cyc]   = bus_sresp;
      window_at[cyc] = window;
      if (rsp_valid) rsp_log.push_back('{cyc, rsp});
      if (beat_out.valid && beat_ready) beat_log.push_back('{cyc, beat_out});
      if (mf_state_wr.valid) state_log.push_back('{cyc, mf_state_wr});
      if (sp_state_wr.valid) state_log.push_back('{cyc, sp_state_wr});
      for (int b = 0; b < Banks; b++) begin
        if (side_gnt[b]) side_log.push_back('{cyc, b, side_req[b]});
      end
      if (sb_done.valid) sb_log.push_back(sb_done);
      if (perf[0].valid) perf_log.push_back(perf[0]);
      if (perf[1].valid) perf_log.push_back(perf[1]);
      if (regs_err.valid) err_log.push_back(regs_err);
      if (mf_wake.line_valid || mf_wake.mshr_free) wake_log.push_back(mf_wake);
      if (wb_wake.line_valid || wb_wake.wb_free) wake_log.push_back(wb_wake);
      if (rsp_urgent) urgent_cycles++;
      if (bank_urgent != '0) bank_urgent_cycles++;
    end
  end

  // Helpers
  function automatic logic [WordW-1:0] word_of(logic [LineAddrW-1:0] line, int w, int salt);
    return {line[31:0], 8'(salt), 21'h0, 3'(w)};
  endfunction

  function automatic logic [BeatW-1:0] half_of(logic [LineAddrW-1:0] line, int half, int salt);
    logic [BeatW-1:0] data;
    for (int w = 0; w < BeatWords; w++) begin
      data[w*WordW+:WordW] = word_of(line, half * BeatWords + w, salt);
    end
    return data;
  endfunction

  function automatic logic [LineAddrW-1:0] mkline(int tag, int set);
    return {27'(tag), 7'(set)};
  endfunction

  task automatic check(bit cond, string msg);
    if (!cond) begin
      $error("cycle %0d: %s", cyc, msg);
      errors++;
    end
  endtask

  task automatic next(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic reset_all();
    rst_n        = 1'b0;
    lookup_valid = 1'b0;
    lookup_line  = '0;
    lookup_store = 1'b0;
    alloc_req    = '0;
    victim_req   = '0;
    tag_wr       = '0;
    tb_state_wr  = '0;
    pend_wr      = '0;
    rsp_ready    = 1'b1;
    beat_ready   = 1'b1;
    side_enable  = '1;
    snoop_at.delete();
    force_kill_at.delete();
    cm_shared_at.delete();
    cm_owner_at.delete();
    beat_at.delete();
    cmpl_at.delete();
    resp_at.delete();
    window_at.delete();
    rsp_log.delete();
    beat_log.delete();
    state_log.delete();
    side_log.delete();
    sb_log.delete();
    perf_log.delete();
    err_log.delete();
    wake_log.delete();
    urgent_cycles      = 0;
    bank_urgent_cycles = 0;
    next(3);
    rst_n = 1'b1;
    next(2);
  endtask

  // Pipeline actions
  task automatic alloc(logic [LineAddrW-1:0] line, int way, mshr_req_e req, mshr_target_t target);
    int n = 0;
    while (!alloc_ready && n < Wait) begin
      next();
      n++;
    end
    check(alloc_ready, "MSHR allocation not ready");
    alloc_req        = '0;
    alloc_req.valid  = 1'b1;
    alloc_req.line   = line;
    alloc_req.way    = WayW'(way);
    alloc_req.req    = req;
    alloc_req.target = target;
    tb_state_wr.valid = 1'b1;
    tb_state_wr.set   = set_of_line(line);
    tb_state_wr.way   = WayW'(way);
    tb_state_wr.state = (req == MREQ_UPGRADE) ? LS_UPG_S : LS_FILL;
    next();
    alloc_req   = '0;
    tb_state_wr = '0;
  endtask

  task automatic set_line(logic [LineAddrW-1:0] line, int way, line_state_e state, int salt);
    logic [TagRowW-1:0] row;
    row = '0;
    for (int w = 0; w < Ways; w++) begin
      row[w*TagW+:TagW] = (w == way) ? tag_of_line(line) : TagW'(w + 1);
    end
    tag_wr.valid      = 1'b1;
    tag_wr.set        = set_of_line(line);
    tag_wr.row        = row;
    tb_state_wr.valid = 1'b1;
    tb_state_wr.set   = set_of_line(line);
    tb_state_wr.way   = WayW'(way);
    tb_state_wr.state = state;
    for (int b = 0; b < Banks; b++) begin
      array_q[b][set_of_line(line)][way] = half_of(line, b, salt);
    end
    next();
    tag_wr      = '0;
    tb_state_wr = '0;
  endtask

  // Look the line up as S1 would, then send the merge in the next cycle if it was offered
  task automatic try_merge(input logic [LineAddrW-1:0] line, input mshr_target_t target,
                           output bit taken);
    logic [MshrW-1:0] idx;
    lookup_valid = 1'b1;
    lookup_line  = line;
    lookup_store = target.kind == TGT_STORE;
    #1;
    taken = mf_lookup.mshr_hit && mf_lookup.mshr_merge_ok;
    idx   = mf_lookup.mshr_idx;
    next();
    lookup_valid = 1'b0;
    lookup_store = 1'b0;
    if (taken) begin
      alloc_req          = '0;
      alloc_req.valid    = 1'b1;
      alloc_req.merge    = 1'b1;
      alloc_req.mshr_idx = idx;
      alloc_req.line     = line;
      alloc_req.target   = target;
      next();
      alloc_req = '0;
    end
  endtask

  task automatic merge(logic [LineAddrW-1:0] line, mshr_target_t target);
    bit taken;
    try_merge(line, target, taken);
    check(taken, $sformatf("merge of a %s target into line %h refused", target.kind.name(), line));
  endtask

  task automatic no_merge(logic [LineAddrW-1:0] line, mshr_target_t target);
    bit taken;
    try_merge(line, target, taken);
    check(!taken, $sformatf("merge of a %s target into line %h offered", target.kind.name(), line));
  endtask

  function automatic mshr_target_t load_target(int thread, int tag, int word);
    mshr_target_t t;
    t        = '0;
    t.kind   = TGT_LOAD;
    t.thread = ThreadW'(thread);
    t.tag    = ReqTagW'(tag);
    t.word   = WordSelW'(word);
    t.be     = '1;
    return t;
  endfunction

  function automatic mshr_target_t store_target(int thread, int sb, int word, logic [7:0] be,
                                                logic [WordW-1:0] data);
    mshr_target_t t;
    t        = '0;
    t.kind   = TGT_STORE;
    t.thread = ThreadW'(thread);
    t.word   = WordSelW'(word);
    t.be     = be;
    t.data   = data;
    t.sb_idx = SbW'(sb);
    return t;
  endfunction

  // Bus actions
  task automatic wait_req(bus_cmd_e cmd, logic [LineAddrW-1:0] line, int src_tag);
    int n = 0;
    while (!(bus_req.valid && (bus_req.cmd == cmd) && (bus_req.line == line) &&
             (bus_req.src_tag == SrcTagW'(src_tag))) && n < Wait) begin
      next();
      n++;
    end
    check(n < Wait, $sformatf("no %s request for line %h tag %0d", cmd.name(), line, src_tag));
  endtask

  // Broadcast in the next cycle and return its cycle
  task automatic bcast(output int t, input logic [AgentW-1:0] src, input int src_tag,
                       input bus_cmd_e cmd, input logic [LineAddrW-1:0] line, input int tid,
                       input bit kill = 0, input bit shared = 0, input bit owner = 0);
    bus_snoop_t s;
    t         = cyc + 1;
    s         = '0;
    s.valid   = 1'b1;
    s.tid     = TxnIdW'(tid);
    s.src     = src;
    s.src_tag = SrcTagW'(src_tag);
    s.cmd     = cmd;
    s.line    = line;
    snoop_at[t]      = s;
    force_kill_at[t] = kill;
    cm_shared_at[t]  = shared;
    cm_owner_at[t]   = owner;
    next();
  endtask

  task automatic resp(input int t, output bus_sresp_t r);
    while (cyc <= t + 3) next();
    r = resp_at[t+3];
    check(r.valid && (r.tid == snoop_at[t].tid), "no snoop response at T+3");
  endtask

  task automatic send_beats(int tid, logic [LineAddrW-1:0] line, int salt, bit err = 0);
    for (int b = 0; b < BeatsPerLine; b++) begin
      bus_beat_t beat;
      beat       = '0;
      beat.valid = 1'b1;
      beat.tid   = TxnIdW'(tid);
      beat.beat  = 1'(b);
      beat.err   = err;
      beat.data  = err ? '0 : half_of(line, b, salt);
      beat_at[cyc+1+b] = beat;
    end
    next(3);
  endtask

  task automatic cmpl(int src_tag);
    bus_cmpl_t c;
    c          = '0;
    c.valid    = 1'b1;
    c.dst      = Self;
    c.src_tag  = SrcTagW'(src_tag);
    cmpl_at[cyc+1] = c;
    next(2);
  endtask

  // Waits on the logs
  task automatic wait_rsp(int count);
    int n = 0;
    while (rsp_log.size() < count && n < Wait) begin
      next();
      n++;
    end
    check(rsp_log.size() == count, $sformatf("%0d load responses, expected %0d",
                                             rsp_log.size(), count));
  endtask

  task automatic wait_state(logic [LineAddrW-1:0] line, int way, line_state_e state);
    int n = 0;
    bit found = 0;
    while (!found && n < Wait) begin
      foreach (state_log[i]) begin
        if ((state_log[i].wr.set == set_of_line(line)) && (state_log[i].wr.way == WayW'(way)) &&
            (state_log[i].wr.state == state)) begin
          found = 1;
        end
      end
      next();
      n++;
    end
    check(found, $sformatf("no %s state write for line %h way %0d", state.name(), line, way));
  endtask

  task automatic wait_beats(int tid, logic [LineAddrW-1:0] line, int salt);
    int n = 0;
    int seen = 0;
    while (seen < 2 && n < Wait) begin
      seen = 0;
      foreach (beat_log[i]) begin
        if (beat_log[i].beat.tid == TxnIdW'(tid)) begin
          seen++;
          check(beat_log[i].beat.data == half_of(line, int'(beat_log[i].beat.beat), salt),
                $sformatf("beat %0d of tid %0d carries wrong data", beat_log[i].beat.beat, tid));
        end
      end
      next();
      n++;
    end
    check(seen == 2, $sformatf("%0d beats sent for tid %0d, expected 2", seen, tid));
  endtask

  function automatic int beats_for(int tid);
    int seen = 0;
    foreach (beat_log[i]) begin
      if (beat_log[i].beat.tid == TxnIdW'(tid)) seen++;
    end
    return seen;
  endfunction

  function automatic bit wrote_half(logic [LineAddrW-1:0] line, int way, int bank,
                                    logic [BeatW-1:0] data);
    foreach (side_log[i]) begin
      if (side_log[i].req.write && (side_log[i].bank == bank) &&
          (side_log[i].req.set == set_of_line(line)) && (side_log[i].req.way == WayW'(way)) &&
          (side_log[i].req.data == data)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit any_write();
    foreach (side_log[i]) begin
      if (side_log[i].req.write) return 1;
    end
    return 0;
  endfunction

  `include "tb_coh_tests.svh"
  `include "tb_coh_merge_tests.svh"
  `include "tb_coh_random.svh"

  // Run every test from its own reset
  initial begin
    // Start out of reset so that the first reset has a falling edge under a random start state
    rst_n  = 1'b1;
    cyc    = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    bus_snoop  = '0;
    bus_grant  = 1'b0;
    bus_commit = '0;
    beat_in    = '0;
    bus_cmpl   = '0;
    #1;
    run_tests($test$plusargs("test=random"));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_coh: %0d tests failed", failed);
    end
    $finish;
  end

endmodule
