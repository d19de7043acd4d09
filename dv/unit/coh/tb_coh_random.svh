// Seeded random traffic against a line-state and data model

localparam int unsigned PoolLines = 9;
localparam int unsigned LineBits  = 2 * BeatW;

// Print each pass driven with +stim_log, to compare runs
bit stim_log;
int unsigned stim_count;

initial begin
  stim_log   = $test$plusargs("stim_log");
  stim_count = 0;
end

typedef enum int {
  OTHER_NONE,
  OTHER_SHARED,
  OTHER_OWNED,
  OTHER_DIRTY
} other_state_e;

typedef struct {
  bit                   store;
  int                   line_idx;
  logic [ThreadW-1:0]   thread;
  logic [ReqTagW-1:0]   tag;
  logic [SbW-1:0]       sb_idx;
  logic [WordSelW-1:0]  word;
  logic [ByteEnW-1:0]   be;
  logic [WordW-1:0]     data;
} rnd_target_t;

typedef struct {
  bit                   valid;
  bit                   merge;
  bit                   local_load;
  bit                   local_store;
  bit                   upgrade;
  int                   line_idx;
  int                   way;
  line_state_e          seen;
  logic [MshrW-1:0]     mshr_idx;
  mshr_req_e            req;
  rnd_target_t          target;
  bit                   victim;
  int                   victim_idx;
} rnd_s2_t;

typedef struct {
  bit                   valid;
  logic [AgentW-1:0]    src;
  bus_cmd_e             cmd;
  int                   line_idx;
  int                   bcast_cyc;
  line_state_e          state_t1;
} rnd_txn_t;

logic         [LineAddrW-1:0] pool_line  [PoolLines];
logic         [LineBits-1:0]  cur_data   [PoolLines];
logic         [LineBits-1:0]  mem_data   [PoolLines];
other_state_e                 other_st   [PoolLines];
int                           protect_to [PoolLines];
int                           last_bcast [PoolLines];
bit                           err_fill   [PoolLines];
rnd_target_t                  tq         [PoolLines][$];
logic         [TagW-1:0]      tag_model  [Sets][Ways];
rnd_txn_t                     txn_of     [int];
logic         [LineBits-1:0]  exp_beats  [int];
int                           exp_line   [int];
bus_snoop_t                   snoop_cmd_of [int];
bit                           exp_to_mem [int];
bit                           load_busy  [ThreadsPerCore][8];
bit                           store_busy [ThreadsPerCore][SbEntries];
int                           beat_free_at;
int                           next_tid;
int                           rnd_loads;
int                           rnd_stores;
int                           rnd_merges;
int                           rnd_other;
int                           rnd_beats_out;
int                           rnd_writebacks;
int                           rnd_errors;

function automatic rnd_s2_t empty_s2();
  rnd_s2_t s2;
  s2.valid       = 0;
  s2.merge       = 0;
  s2.local_load  = 0;
  s2.local_store = 0;
  s2.upgrade     = 0;
  s2.line_idx    = 0;
  s2.way         = -1;
  s2.seen        = LS_I;
  s2.mshr_idx    = '0;
  s2.req         = MREQ_SHARED;
  s2.target      = '{default: 0};
  s2.victim      = 0;
  s2.victim_idx  = -1;
  return s2;
endfunction

function automatic int pool_of(logic [LineAddrW-1:0] line);
  for (int k = 0; k < PoolLines; k++) begin
    if (pool_line[k] == line) return k;
  end
  return -1;
endfunction

function automatic int way_of(int k);
  logic [IndexW-1:0] set = set_of_line(pool_line[k]);
  for (int w = 0; w < Ways; w++) begin
    if ((state_q[set][w] != LS_I) && (tag_model[set][w] == tag_of_line(pool_line[k]))) return w;
  end
  return -1;
endfunction

function automatic logic [LineBits-1:0] array_line(int k, int w);
  logic [IndexW-1:0] set = set_of_line(pool_line[k]);
  return {array_q[1][set][w], array_q[0][set][w]};
endfunction

function automatic logic [LineBits-1:0] random_line();
  logic [LineBits-1:0] d;
  for (int i = 0; i < LineBits / 32; i++) begin
    d[i*32+:32] = stim_word(StreamBench);
  end
  return d;
endfunction

function automatic bit in_window(logic [LineAddrW-1:0] line);
  for (int k = 0; k < SnoopWindow; k++) begin
    if (window[k].valid && (window[k].line == line)) return 1;
  end
  return 0;
endfunction

function automatic bit line_busy_on_bus(int k);
  return (last_bcast[k] + int'(SnoopWindow) > cyc + 1);
endfunction

function automatic logic [LineBits-1:0] merge_bytes(logic [LineBits-1:0] line_data, int word,
                                                    logic [ByteEnW-1:0] be,
                                                    logic [WordW-1:0] data);
  for (int b = 0; b < ByteEnW; b++) begin
    if (be[b]) line_data[word*WordW+b*8+:8] = data[b*8+:8];
  end
  return line_data;
endfunction

// Put two beats on the broadcast response channel
task automatic rnd_send_beats(int tid, logic [LineBits-1:0] data, bit err);
  int at = cyc + 2 + int'(stim_range(StreamBench, 0, 6));
  if (at < beat_free_at) at = beat_free_at;
  for (int b = 0; b < BeatsPerLine; b++) begin
    bus_beat_t beat;
    beat       = '0;
    beat.valid = 1'b1;
    beat.tid   = TxnIdW'(tid);
    beat.beat  = 1'(b);
    beat.err   = err;
    beat.data  = data[b*BeatW+:BeatW];
    beat_at[at+b] = beat;
  end
  beat_free_at = at + 2;
endtask

// Broadcast in the next cycle
task automatic rnd_bcast(logic [AgentW-1:0] src, int src_tag, bus_cmd_e cmd, int k,
                         bit shared, bit owner);
  bus_snoop_t s;
  int         t = cyc + 1;
  s         = '0;
  s.valid   = 1'b1;
  s.tid     = TxnIdW'(next_tid);
  s.src     = src;
  s.src_tag = SrcTagW'(src_tag);
  s.cmd     = cmd;
  s.line    = pool_line[k];
  snoop_at[t]      = s;
  force_kill_at[t] = (protect_to[k] >= t) || (stim_range(StreamBench, 0, 15) == 0);
  cm_shared_at[t]  = shared;
  cm_owner_at[t]   = owner;
  txn_of[next_tid] = '{1, src, cmd, k, t, LS_I};
  last_bcast[k]    = t;
  next_tid         = (next_tid + 1) % TxnIds;
endtask

// Grant the L1's request or broadcast another agent's command
task automatic rnd_fabric(bit traffic);
  if (snoop_at.exists(cyc + 1)) return;
  if (bus_req.valid && (stim_range(StreamBench, 0, 1) == 0)) begin
    int  k = pool_of(bus_req.line);
    bit  owner = (other_st[k] == OTHER_DIRTY) || (other_st[k] == OTHER_OWNED);
    bit  shared = (other_st[k] != OTHER_NONE) || (stim_range(StreamBench, 0, 3) == 0);
    if (k < 0) begin
      check(0, $sformatf("request for line %h outside the pool", bus_req.line));
      return;
    end
    if (line_busy_on_bus(k)) return;
    if (bus_req.cmd == CMD_READ_UNIQUE) shared = 0;
    if (bus_req.cmd inside {CMD_UPGRADE, CMD_WRITE_BACK}) begin
      shared = 0;
      owner  = 0;
    end
    rnd_bcast(Self, int'(bus_req.src_tag), bus_req.cmd, k, shared, owner);
  end else if (traffic && (stim_range(StreamBench, 0, 3) == 0)) begin
    int       k = stim_range(StreamBench, 0, PoolLines - 1);
    bus_cmd_e cmd;
    int       pick = stim_range(StreamBench, 0, 9);
    if (line_busy_on_bus(k)) return;
    if (pick < 4) begin
      cmd = CMD_READ_SHARED;
    end else if (pick < 7) begin
      cmd = CMD_READ_UNIQUE;
    end else if (pick == 7) begin
      cmd = (other_st[k] == OTHER_NONE) ? CMD_CLEAN_SHARED : CMD_UPGRADE;
    end else if (pick == 8) begin
      cmd = (other_st[k] inside {OTHER_NONE, OTHER_SHARED}) ? CMD_CLEAN_INVALID
                                                             : CMD_READ_SHARED;
    end else begin
      cmd = CMD_MAKE_INVALID;
    end
    rnd_other++;
    rnd_bcast(Other, stim_range(StreamBench, 0, 7), cmd, k, 0, 0);
  end
endtask

// Apply a commit to the data model and schedule its beats
task automatic rnd_commit();
  rnd_txn_t   x;
  int         tid;
  int         k;
  bit         our_owner;
  bit         other_owner;
  bus_sresp_t answer;
  if (!bus_commit.valid) return;
  tid = int'(bus_commit.tid);
  if (!txn_of.exists(tid)) return;
  x = txn_of[tid];
  txn_of.delete(tid);
  if (bus_commit.killed) return;
  k = x.line_idx;
  other_owner = (other_st[k] == OTHER_DIRTY) || (other_st[k] == OTHER_OWNED);
  answer = resp_at.exists(x.bcast_cyc + 3) ? resp_at[x.bcast_cyc + 3] : '0;
  our_owner = (x.src != Self) && answer.owner;

  if (x.src == Self) begin
    unique case (x.cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE: begin
        bit err = !other_owner && (stim_range(StreamBench, 0, 11) == 0);
        if (err) err_fill[k] = 1;
        rnd_send_beats(tid, cur_data[k], err);
        if (x.cmd == CMD_READ_UNIQUE) begin
          other_st[k] = OTHER_NONE;
        end else if (other_st[k] == OTHER_DIRTY) begin
          other_st[k] = OTHER_OWNED;
        end
      end
      CMD_UPGRADE: other_st[k] = OTHER_NONE;
      CMD_WRITE_BACK: begin
        exp_beats[tid]  = cur_data[k];
        exp_line[tid]   = k;
        exp_to_mem[tid] = 1;
      end
      default: check(0, $sformatf("unexpected own command %s", x.cmd.name()));
    endcase
    return;
  end

  // Another agent's command: the owner supplies, the requester protects the line a while
  if (our_owner) begin
    check(cmd_wants_data(x.cmd), $sformatf("owner answer to %s", x.cmd.name()));
    exp_beats[tid]  = cur_data[k];
    exp_line[tid]   = k;
    exp_to_mem[tid] = x.cmd inside {CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE};
  end else if (x.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE}) begin
    bit err = !other_owner && (stim_range(StreamBench, 0, 11) == 0);
    if (err) err_fill[k] = 1;
    if (!other_owner) begin
      check(mem_data[k] == cur_data[k], $sformatf("memory stale for line %h with no owner",
                                                 pool_line[k]));
    end
    rnd_send_beats(tid, cur_data[k], err);
  end
  protect_to[k] = cyc + (our_owner ? 40 : 16);

  unique case (x.cmd)
    CMD_READ_SHARED: begin
      if (other_st[k] == OTHER_NONE) other_st[k] = OTHER_SHARED;
    end
    CMD_READ_UNIQUE, CMD_UPGRADE: begin
      other_st[k] = OTHER_DIRTY;
      cur_data[k] = random_line();
    end
    CMD_CLEAN_SHARED: ;
    CMD_CLEAN_INVALID: other_st[k] = OTHER_NONE;
    default: begin
      other_st[k] = OTHER_NONE;
      cur_data[k] = mem_data[k];
    end
  endcase
endtask

// Check the snoop answer of another agent's command against the line state at T+1
task automatic rnd_check_answer();
  int t = cyc - 3;
  if (!snoop_at.exists(t) || (snoop_at[t].src == Self) || !bus_sresp.valid) return;
  if (!txn_of.exists(int'(snoop_at[t].tid))) return;
  begin
    rnd_txn_t    x = txn_of[int'(snoop_at[t].tid)];
    line_state_e st = x.state_t1;
    if (!bus_sresp.kill && cmd_wants_data(x.cmd) && (st inside {LS_M, LS_O, LS_UPG_O})) begin
      check(bus_sresp.owner, $sformatf("line %h held %s did not answer owner to %s",
                                       pool_line[x.line_idx], st.name(), x.cmd.name()));
    end
    if (!bus_sresp.kill && (x.cmd == CMD_READ_SHARED) &&
        (st inside {LS_S, LS_E, LS_O, LS_M, LS_UPG_S, LS_UPG_O})) begin
      check(bus_sresp.shared, $sformatf("line %h held %s did not answer shared",
                                        pool_line[x.line_idx], st.name()));
    end
    if (bus_sresp.owner) begin
      check(cmd_wants_data(x.cmd), $sformatf("owner answer to %s", x.cmd.name()));
    end
  end
endtask

// Record the line state that stage 1 of each snoop reads
task automatic rnd_note_t1();
  int t = cyc - 1;
  if (!snoop_at.exists(t) || !txn_of.exists(int'(snoop_at[t].tid))) return;
  begin
    int k = txn_of[int'(snoop_at[t].tid)].line_idx;
    int w = way_of(k);
    txn_of[int'(snoop_at[t].tid)].state_t1 =
        (w < 0) ? LS_I : state_q[set_of_line(pool_line[k])][w];
  end
endtask

// Match a served target with the oldest one of its line
task automatic rnd_serve(rnd_target_t got, bit err, core_rsp_t rsp);
  int k = got.line_idx;
  rnd_target_t want;
  if (tq[k].size() == 0) begin
    check(0, $sformatf("target served for line %h with none waiting", pool_line[k]));
    return;
  end
  want = tq[k].pop_front();
  check((want.store == got.store) && (want.thread == got.thread) &&
        (got.store ? (want.sb_idx == got.sb_idx) : (want.tag == got.tag)),
        $sformatf("line %h targets served out of arrival order", pool_line[k]));
  if (err) begin
    rnd_errors++;
    check(err_fill[k], $sformatf("error on line %h without an errored fill", pool_line[k]));
  end else if (want.store) begin
    cur_data[k] = merge_bytes(cur_data[k], int'(want.word), want.be, want.data);
  end else begin
    check(rsp.status == RSP_OKAY, "load target status");
    check(rsp.data == cur_data[k][int'(want.word)*WordW+:WordW],
          $sformatf("load target of line %h word %0d: %h, expected %h", pool_line[k],
                    want.word, rsp.data, cur_data[k][int'(want.word)*WordW+:WordW]));
  end
endtask

// Pick a pass and look its line up in S1
task automatic rnd_s1_drive(output rnd_s2_t s2);
  int                k = stim_range(StreamBench, 0, PoolLines - 1);
  bit                store = stim_range(StreamBench, 0, 9) < 4;
  int                thread = stim_range(StreamBench, 0, ThreadsPerCore - 1);
  int                w = way_of(k);
  logic [IndexW-1:0] set = set_of_line(pool_line[k]);
  s2 = empty_s2();
  s2.line_idx = k;
  s2.target.store    = store;
  s2.target.line_idx = k;
  s2.target.thread   = ThreadW'(thread);
  s2.target.word     = WordSelW'(stim_range(StreamBench, 0, WordsPerLine - 1));
  s2.target.be       = store ? 8'(1 << stim_range(StreamBench, 0, 7)) : '1;
  s2.target.data     = stim_dword(StreamBench);
  if (store) begin
    int e = stim_range(StreamBench, 0, SbEntries - 1);
    if (store_busy[thread][e]) return;
    s2.target.sb_idx = SbW'(e);
  end else begin
    int g = stim_range(StreamBench, 0, 7);
    if (load_busy[thread][g]) return;
    s2.target.tag = ReqTagW'(g);
  end

  lookup_valid = 1'b1;
  lookup_line  = pool_line[k];
  lookup_store = store;
  s2.way       = w;
  if (stim_log) begin
    $display("stim pass %0d cycle %0d line %h store %0d thread %0d word %0d be %h data %h",
             stim_count, cyc, pool_line[k], store, thread, s2.target.word, s2.target.be,
             s2.target.data);
  end
  stim_count++;
endtask

// Decide in S1 what the pass does in S2
task automatic rnd_s1_decide(inout rnd_s2_t s2);
  int                k = s2.line_idx;
  bit                store = s2.target.store;
  int                w = s2.way;
  logic [IndexW-1:0] set = set_of_line(pool_line[k]);
  if (!lookup_valid) return;
  if (mf_lookup.mshr_hit) begin
    if (mf_lookup.mshr_merge_ok) begin
      s2.valid    = 1;
      s2.merge    = 1;
      s2.mshr_idx = mf_lookup.mshr_idx;
    end
    return;
  end
  if (wb_lookup_hit) return;
  if (w >= 0) begin
    line_state_e st = state_q[set][w];
    s2.way  = w;
    s2.seen = st;
    if (st inside {LS_FILL, LS_UPG_S, LS_UPG_O, LS_COPY_O, LS_COPY_I}) return;
    s2.valid = 1;
    if (!store) begin
      s2.local_load = 1;
    end else if (st inside {LS_E, LS_M}) begin
      s2.local_store = 1;
    end else begin
      s2.upgrade = 1;
      s2.req     = MREQ_UPGRADE;
    end
    return;
  end

  // Miss: a free way first, else a stable victim
  s2.way = -1;
  for (int v = Ways - 1; v >= 0; v--) begin
    if (state_q[set][v] == LS_I) s2.way = v;
  end
  if (s2.way < 0) begin
    int v = stim_range(StreamBench, 0, Ways - 1);
    if (state_q[set][v] inside {LS_FILL, LS_UPG_S, LS_UPG_O, LS_COPY_O, LS_COPY_I}) return;
    s2.way = v;
    s2.victim = state_q[set][v] inside {LS_M, LS_O};
    s2.victim_idx = pool_of({tag_model[set][v], set});
  end
  s2.seen  = state_q[set][s2.way];
  s2.valid = 1;
  s2.req   = store ? MREQ_UNIQUE : MREQ_SHARED;
endtask

// Carry out the S2 pass if nothing changed since S1
task automatic rnd_s2(rnd_s2_t s2);
  int                k = s2.line_idx;
  logic [IndexW-1:0] set = set_of_line(pool_line[k]);
  mshr_target_t      t;
  if (!s2.valid) return;
  if (!s2.merge) begin
    if ((state_q[set][s2.way] != s2.seen) ||
        (sp_state_wr.valid && (sp_state_wr.set == set)) ||
        (mf_state_wr.valid && (mf_state_wr.set == set))) return;
  end
  t        = '0;
  t.kind   = s2.target.store ? TGT_STORE : TGT_LOAD;
  t.thread = s2.target.thread;
  t.tag    = s2.target.tag;
  t.word   = s2.target.word;
  t.be     = s2.target.be;
  t.data   = s2.target.data;
  t.sb_idx = s2.target.sb_idx;

  if (s2.local_load) begin
    check(array_line(k, s2.way)[int'(s2.target.word)*WordW+:WordW] ==
          cur_data[k][int'(s2.target.word)*WordW+:WordW],
          $sformatf("load hit on line %h held %s reads stale data", pool_line[k], s2.seen.name()));
    rnd_loads++;
    return;
  end
  if (s2.local_store) begin
    logic [LineBits-1:0] d;
    if (in_window(pool_line[k])) return;
    d = merge_bytes(array_line(k, s2.way), int'(s2.target.word), s2.target.be, s2.target.data);
    array_q[0][set][s2.way] = d[0+:BeatW];
    array_q[1][set][s2.way] = d[BeatW+:BeatW];
    cur_data[k] = merge_bytes(cur_data[k], int'(s2.target.word), s2.target.be, s2.target.data);
    if (s2.seen == LS_E) begin
      tb_state_wr = '{valid: 1'b1, set: set, way: WayW'(s2.way), state: LS_M};
    end
    rnd_stores++;
    return;
  end

  if (s2.merge) begin
    alloc_req          = '0;
    alloc_req.valid    = 1'b1;
    alloc_req.merge    = 1'b1;
    alloc_req.mshr_idx = s2.mshr_idx;
    alloc_req.line     = pool_line[k];
    alloc_req.target   = t;
    rnd_merges++;
  end else begin
    if (in_window(pool_line[k]) || !alloc_ready) return;
    if (s2.victim && (in_window(pool_line[s2.victim_idx]) || !victim_ready)) return;
    if ((s2.seen != LS_I) && !s2.upgrade && (s2.victim_idx >= 0) &&
        in_window(pool_line[s2.victim_idx])) return;
    alloc_req        = '0;
    alloc_req.valid  = 1'b1;
    alloc_req.line   = pool_line[k];
    alloc_req.way    = WayW'(s2.way);
    alloc_req.req    = s2.req;
    alloc_req.target = t;
    tb_state_wr.valid = 1'b1;
    tb_state_wr.set   = set;
    tb_state_wr.way   = WayW'(s2.way);
    if (s2.upgrade) begin
      tb_state_wr.state = (s2.seen == LS_O) ? LS_UPG_O : LS_UPG_S;
    end else begin
      logic [TagRowW-1:0] row;
      tb_state_wr.state = LS_FILL;
      if (s2.victim) begin
        victim_req       = '0;
        victim_req.valid = 1'b1;
        victim_req.line  = pool_line[s2.victim_idx];
        victim_req.way   = WayW'(s2.way);
        victim_req.state = s2.seen;
      end
      tag_model[set][s2.way] = tag_of_line(pool_line[k]);
      for (int v = 0; v < Ways; v++) row[v*TagW+:TagW] = tag_model[set][v];
      tag_wr = '{valid: 1'b1, set: set, row: row};
      err_fill[k] = 0;
    end
  end
  tq[k].push_back(s2.target);
  if (s2.target.store) begin
    store_busy[s2.target.thread][s2.target.sb_idx] = 1;
  end else begin
    load_busy[s2.target.thread][s2.target.tag] = 1;
  end
endtask

// Watch what the units send back in this cycle
task automatic rnd_observe();
  if (rsp_valid) begin
    rnd_target_t got;
    int          k = -1;
    for (int j = 0; j < PoolLines; j++) begin
      if ((tq[j].size() > 0) && !tq[j][0].store && (tq[j][0].thread == rsp.thread) &&
          (tq[j][0].tag == rsp.tag)) k = j;
    end
    check(k >= 0, $sformatf("load response thread %0d tag %0d matches no waiting target",
                            rsp.thread, rsp.tag));
    if (k >= 0) begin
      got = tq[k][0];
      rnd_serve(got, rsp.status == RSP_ERROR, rsp);
      load_busy[rsp.thread][rsp.tag] = 0;
    end
  end
  if (sb_done.valid) begin
    rnd_target_t got;
    int          k = -1;
    for (int j = 0; j < PoolLines; j++) begin
      if ((tq[j].size() > 0) && tq[j][0].store && (tq[j][0].thread == sb_done.thread) &&
          (tq[j][0].sb_idx == sb_done.idx)) k = j;
    end
    check(k >= 0, $sformatf("store done thread %0d entry %0d matches no waiting target",
                            sb_done.thread, sb_done.idx));
    if (k >= 0) begin
      got = tq[k][0];
      rnd_serve(got, sb_done.err, '0);
      store_busy[sb_done.thread][sb_done.idx] = 0;
    end
  end

  // Beats sent by this cache carry the latest data
  if (beat_out.valid && beat_ready) begin
    int tid = int'(beat_out.tid);
    rnd_beats_out++;
    if (!exp_beats.exists(tid)) begin
      check(0, $sformatf("beat for tid %0d that this cache does not own", tid));
    end else begin
      check(beat_out.data == exp_beats[tid][int'(beat_out.beat)*BeatW+:BeatW],
            $sformatf("beat %0d of tid %0d carries stale data", beat_out.beat, tid));
      if (beat_out.beat) begin
        if (exp_to_mem[tid]) mem_data[exp_line[tid]] = exp_beats[tid];
        exp_beats.delete(tid);
      end
    end
  end

  // An installed fill holds the latest data
  if (mf_state_wr.valid && (mf_state_wr.state != LS_I)) begin
    int k = pool_of({tag_model[mf_state_wr.set][mf_state_wr.way], mf_state_wr.set});
    if (k >= 0) begin
      check(array_line(k, int'(mf_state_wr.way)) == cur_data[k],
            $sformatf("line %h installed %s with stale data", pool_line[k],
                      mf_state_wr.state.name()));
    end
  end
endtask

// Send a completion for each WriteBack once its beats have gone
task automatic rnd_completions();
  if (beat_out.valid && beat_ready && beat_out.beat) begin
    int tid = int'(beat_out.tid);
    if (snoop_cmd_of.exists(tid) && (snoop_cmd_of[tid].cmd == CMD_WRITE_BACK)) begin
      bus_cmpl_t c;
      int        at = cyc + 2 + int'(stim_range(StreamBench, 0, 5));
      while (cmpl_at.exists(at)) at++;
      c         = '0;
      c.valid   = 1'b1;
      c.dst     = Self;
      c.src_tag = snoop_cmd_of[tid].src_tag;
      cmpl_at[at] = c;
      snoop_cmd_of.delete(tid);
      rnd_writebacks++;
    end
  end
endtask

task automatic test_random();
  int      cycles = 4000;
  int      drain;
  rnd_s2_t s2;
  rnd_s2_t s2_next;
  bit      quiet;
  void'($value$plusargs("cycles=%d", cycles));
  for (int k = 0; k < PoolLines; k++) begin
    pool_line[k]  = mkline(k + 1, (k < 6) ? 20 : 21);
    cur_data[k]   = random_line();
    mem_data[k]   = cur_data[k];
    other_st[k]   = OTHER_NONE;
    protect_to[k] = -1;
    last_bcast[k] = -100;
    err_fill[k]   = 0;
    tq[k].delete();
  end
  for (int s = 0; s < Sets; s++) begin
    for (int w = 0; w < Ways; w++) tag_model[s][w] = '0;
  end
  txn_of.delete();
  exp_beats.delete();
  exp_line.delete();
  exp_to_mem.delete();
  snoop_cmd_of.delete();
  load_busy    = '{default: 0};
  store_busy   = '{default: 0};
  beat_free_at = 0;
  next_tid     = 0;
  rnd_loads = 0;
  rnd_stores = 0;
  rnd_merges = 0;
  rnd_other = 0;
  rnd_beats_out = 0;
  rnd_writebacks = 0;
  rnd_errors = 0;
  s2 = empty_s2();

  for (int n = 0; n < cycles + 3000; n++) begin
    bit traffic = n < cycles;
    // Drive this cycle's inputs
    alloc_req    = '0;
    victim_req   = '0;
    tb_state_wr  = '0;
    tag_wr       = '0;
    lookup_valid = 1'b0;
    lookup_store = 1'b0;
    rsp_ready    = stim_range(StreamBench, 0, 3) != 0;
    beat_ready   = stim_range(StreamBench, 0, 4) != 0;
    rnd_s2(s2);
    s2_next = empty_s2();
    if (traffic && (stim_range(StreamBench, 0, 1) == 0)) begin
      rnd_s1_drive(s2_next);
    end
    #1;
    rnd_s1_decide(s2_next);

    // Watch this cycle's outputs
    rnd_note_t1();
    rnd_check_answer();
    rnd_commit();
    if (snoop_at.exists(cyc) && snoop_at[cyc].src == Self) begin
      snoop_cmd_of[int'(snoop_at[cyc].tid)] = snoop_at[cyc];
    end
    rnd_observe();
    rnd_completions();
    rnd_fabric(traffic);
    s2 = s2_next;
    if ((n % 1000) == 0) begin
      $display("  cycle %0d: %0d load hits, %0d store hits, %0d merges, %0d other commands, %0d beats out",
               n, rnd_loads, rnd_stores, rnd_merges, rnd_other, rnd_beats_out);
    end
    next();
    if (!traffic) begin
      bit idle = alloc_ready && !bus_req.valid;
      for (int k = 0; k < PoolLines; k++) idle = idle && (tq[k].size() == 0);
      for (int e = 0; e < WbEntries; e++) idle = idle && !u_wb_buffer.ent_q[e].valid;
      if (idle && (live_mshrs() == 0)) break;
    end
  end

  // Everything answered and the data agrees
  for (int k = 0; k < PoolLines; k++) begin
    int w = way_of(k);
    check(tq[k].size() == 0, $sformatf("line %h: %0d targets never served", pool_line[k],
                                       tq[k].size()));
    if ((w >= 0) && (state_q[set_of_line(pool_line[k])][w] inside {LS_S, LS_E, LS_O, LS_M})) begin
      check(array_line(k, w) == cur_data[k], $sformatf("line %h holds stale data", pool_line[k]));
    end
    if (!((w >= 0) && (state_q[set_of_line(pool_line[k])][w] inside {LS_O, LS_M})) &&
        !(other_st[k] inside {OTHER_DIRTY, OTHER_OWNED})) begin
      check(mem_data[k] == cur_data[k], $sformatf("memory stale for line %h", pool_line[k]));
    end
  end
  check(live_mshrs() == 0, "MSHRs still busy after the drain");
  $display("  %0d load hits, %0d store hits, %0d merges, %0d other commands, %0d beats out",
           rnd_loads, rnd_stores, rnd_merges, rnd_other, rnd_beats_out);
  $display("  %0d writebacks, %0d targets ended by a fill error", rnd_writebacks, rnd_errors);
endtask

function automatic int live_mshrs();
  int n = 0;
  for (int i = 0; i < Mshrs; i++) begin
    if (u_mshr_file.entry[i].valid) n++;
  end
  return n;
endfunction
