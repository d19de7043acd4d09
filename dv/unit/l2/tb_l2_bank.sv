// L2 bank testbench

module tb_l2_bank;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l2_pkg::*;
  import tsd_dv_pkg::*;

  localparam logic [L2BankW-1:0] Bank = 2'd1;
  localparam int unsigned Agents = 4;
  localparam int unsigned NoAgent = 99;
  localparam int unsigned ErrorLimit = 10;

  typedef logic [63:0] line_words_t[WordsPerLine];

  // One bus transaction as the fabric and the L1s see it
  typedef struct {
    logic [TxnIdW-1:0] tid;
    int unsigned       src;
    logic [SrcTagW-1:0] src_tag;
    bus_cmd_e          cmd;
    longint unsigned   line;
    longint            t;
    bit                tb_kill;
    bit                bank_kill;
    int unsigned       owner;
    bit                done;
    bit                killed;
    int unsigned       beats;
    line_words_t       expect_words;
    bit                expect_poison[WordsPerLine];
    bit                expect_err;
    bit                probe;
    bit                cancelled;
  } txn_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned   line;
    longint            due;
    int unsigned       beat;
  } axi_rd_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    longint unsigned   line;
    longint            due;
    logic [1:0]        resp;
  } axi_wr_t;

  logic                         clk;
  logic                         rst_n;
  bus_snoop_t                   snoop;
  bus_sresp_t                   sresp;
  bus_commit_t                  commit;
  bus_req_t                     bank_req;
  logic                         req_ready;
  bus_beat_t                    bank_beat;
  logic                         beat_ready;
  bus_beat_t                    beat_bcast;
  bus_cmpl_t                    cmpl;
  logic                         cmpl_ready;
  l2_rd_req_t                   rd_req;
  logic                         rd_ready;
  l2_rd_beat_t                  rd_beat;
  l2_wr_beat_t                  wr_beat;
  logic                         wr_ready;
  l2_wr_rsp_t                   wr_rsp;
  err_event_t                   err;
  inj_done_t                    inj_done;
  logic                         maint_done;
  logic                         sweep;
  maint_req_t                   maint;
  inj_ctrl_t                    inj;

  // Test state
  string                        test_name;
  int unsigned                  passed;
  int unsigned                  failed;
  bit                           in_reset;
  longint                       cycle_limit = 120000;
  longint                       reset_release;

  // Transactions: queued broadcasts, those in the window, all by ID
  txn_t                         txns                [TxnIds];
  bit                           tid_busy            [TxnIds];
  int                           snoop_queue         [$];
  int                           window              [$];
  bus_beat_t                    tb_beats            [$];
  longint                       tb_beat_due         [$];
  bus_beat_t                    bank_beat_taken;
  bit                           bank_beat_pending;

  // Snarfers and the clean-eviction notice that a transaction carries to its commit
  bit           [   Agents-1:0] txn_snarf           [TxnIds];
  bit                           txn_victim_valid    [TxnIds];
  longint unsigned              txn_victim_line     [TxnIds];

  // The L1s: holders, owner and its dirty data, lines with a transaction in flight
  bit           [   Agents-1:0] holders             [longint unsigned];
  bit           [   Agents-1:0] prior_holders       [longint unsigned];
  int unsigned                  owner               [longint unsigned];
  line_words_t                  owner_data          [longint unsigned];
  bit                           line_busy           [longint unsigned];

  // What a read without owner must return, and AXI memory
  line_words_t                  memside             [longint unsigned];
  bit                           memside_poison      [longint unsigned][WordsPerLine];
  line_words_t                  axi_words           [longint unsigned];
  bit                           axi_pois            [longint unsigned][WordsPerLine];

  // AXI slave state and knobs
  axi_rd_t                      reads               [$];
  axi_wr_t                      writes_done         [$];
  bit                           rd_id_busy          [32];
  bit                           line_at_axi         [longint unsigned];
  int unsigned                  axi_reads_of        [longint unsigned];
  logic         [          1:0] read_error          [longint unsigned];
  bit                           read_poison         [longint unsigned];
  logic         [          1:0] write_error         [longint unsigned];
  longint                       bresp_cycle         [longint unsigned];
  bit                           hold_reads;
  bit                           hold_requests;
  int unsigned                  axi_lat_lo = 4;
  int unsigned                  axi_lat_hi = 40;
  int unsigned                  ready_pct = 80;
  int unsigned                  binv_kill_pct = 0;
  int unsigned                  l1_kill_pct = 0;
  bit                           wr_open;
  logic         [   AxiIdW-1:0] wr_id;
  longint unsigned              wr_line;
  logic         [    BeatW-1:0] wr_data0;
  logic         [BeatWords-1:0] wr_pois0;

  // Completions expected, error events seen, BackInvalidates
  int                           cmpl_expect         [$];
  err_event_t                   err_seen            [$];
  int unsigned                  binv_count;
  int unsigned                  binv_killed;
  longint                       last_binv_req;
  int unsigned                  bank_kills;

  // Maintenance walk: done pulses, BackInvalidates and AXI writes per line, meetings seen
  int unsigned                  walk_dones;
  int unsigned                  axi_writes;
  int unsigned                  binv_of             [longint unsigned];
  int unsigned                  axi_writes_of       [longint unsigned];
  int unsigned                  walk_miss_retries;
  int unsigned                  walk_kills;
  int unsigned                  inj_dones;

  // Clock, with the cycle count advanced just before each rising edge
  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #1 clk = 1'b0;
      #1 cycle++;
      clk = 1'b1;
    end
  end

  tsd_l2_bank #(
      .BankId(Bank)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .bus_bank_snoop_i     (snoop),
      .bank_bus_sresp_o     (sresp),
      .bus_bank_commit_i    (commit),
      .bank_bus_req_o       (bank_req),
      .bus_bank_req_ready_i (req_ready),
      .bank_bus_beat_o      (bank_beat),
      .bus_bank_beat_ready_i(beat_ready),
      .bus_bank_beat_i      (beat_bcast),
      .bank_bus_cmpl_o      (cmpl),
      .bus_bank_cmpl_ready_i(cmpl_ready),
      .bank_mem_rd_o        (rd_req),
      .mem_bank_rd_ready_i  (rd_ready),
      .mem_bank_rd_i        (rd_beat),
      .bank_mem_wr_o        (wr_beat),
      .mem_bank_wr_ready_i  (wr_ready),
      .mem_bank_wrsp_i      (wr_rsp),
      .bank_regs_err_o      (err),
      .regs_bank_inj_i      (inj),
      .bank_regs_inj_done_o (inj_done),
      .regs_bank_maint_i    (maint),
      .bank_regs_maint_done_o(maint_done),
      .bank_top_sweep_o     (sweep)
  );

  // ---------------------------------------------------------------------------------------------
  // Models

  function automatic bit chance(int unsigned percent);
    return stim_range(StreamBench, 99) < percent;
  endfunction

  function automatic bit own_line(longint unsigned line);
    return l2_bank_of(LineAddrW'(line)) == Bank;
  endfunction

  function automatic line_words_t initial_line(longint unsigned line);
    line_words_t words;
    for (int word = 0; word < WordsPerLine; word++) begin
      words[word] = initial_word(line * WordsPerLine + word);
    end
    return words;
  endfunction

  function automatic void touch(longint unsigned line);
    if (memside.exists(line)) return;
    memside[line] = initial_line(line);
    axi_words[line] = initial_line(line);
    for (int word = 0; word < WordsPerLine; word++) begin
      memside_poison[line][word] = 1'b0;
      axi_pois[line][word] = 1'b0;
    end
    holders[line] = '0;
    owner[line] = NoAgent;
    line_busy[line] = 1'b0;
    axi_reads_of[line] = 0;
  endfunction

  function automatic line_words_t random_line();
    line_words_t words;
    foreach (words[word]) words[word] = stim_dword(StreamBench);
    return words;
  endfunction

  function automatic line_words_t zero_line();
    line_words_t words;
    foreach (words[word]) words[word] = '0;
    return words;
  endfunction

  // Line number of way k of a set of this bank
  function automatic longint unsigned bank_line(int unsigned set, int unsigned tag);
    return longint'(l2_line_of(L2TagW'(tag + 64), L2SetW'(set), Bank));
  endfunction

  // An ID is granted again two cycles after it frees at the earliest; take them in turn
  int unsigned next_tid;
  longint tid_freed[TxnIds];

  function automatic int free_tid();
    for (int step = 0; step < TxnIds; step++) begin
      int tid;
      tid = (next_tid + step) % TxnIds;
      if (!tid_busy[tid] && (cycle >= tid_freed[tid] + 3)) begin
        next_tid = tid + 1;
        return tid;
      end
    end
    return -1;
  endfunction

  // Commit of a transaction: the L1s change state, the memory side must act
  function automatic void apply_commit(int tid);
    txn_t t;
    longint unsigned line;
    t = txns[tid];
    line = t.line;
    case (t.cmd)
      CMD_READ_SHARED: begin
        if (!fill_fails(line) || (t.owner != NoAgent)) holders[line] |= txn_snarf[tid] | (Agents'(1) << t.src);
      end
      CMD_READ_UNIQUE: begin
        if (!fill_fails(line) || (t.owner != NoAgent)) begin
          holders[line] = '0;
          holders[line][t.src] = 1'b1;
          owner[line] = t.src;
          owner_data[line] = random_line();
        end
      end
      CMD_UPGRADE: begin
        holders[line] = '0;
        holders[line][t.src] = 1'b1;
        owner[line] = t.src;
        owner_data[line] = random_line();
      end
      CMD_MAKE_UNIQUE: begin
        holders[line] = '0;
        holders[line][t.src] = 1'b1;
        owner[line] = t.src;
        owner_data[line] = zero_line();
      end
      CMD_WRITE_BACK: begin
        memside[line] = owner_data[line];
        for (int word = 0; word < WordsPerLine; word++) memside_poison[line][word] = 1'b0;
        holders[line][t.src] = 1'b0;
        owner[line] = NoAgent;
      end
      CMD_CLEAN_SHARED: begin
        if (t.owner != NoAgent) memside[line] = owner_data[line];
      end
      CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE: begin
        if (t.owner != NoAgent) begin
          memside[line] = owner_data[line];
          for (int word = 0; word < WordsPerLine; word++) memside_poison[line][word] = 1'b0;
        end
        holders[line] = '0;
        owner[line] = NoAgent;
      end
      CMD_MAKE_INVALID: begin
        holders[line] = '0;
        owner[line] = NoAgent;
        memside[line] = axi_words[line];
        for (int word = 0; word < WordsPerLine; word++) begin
          memside_poison[line][word] = axi_pois[line][word];
        end
      end
      default: ;
    endcase
  endfunction

  // Beats a transaction needs after its commit, and who sends them
  function automatic void plan_data(int tid, line_words_t owner_data_before);
    txn_t t;
    t = txns[tid];
    t.beats = 0;
    if ((t.cmd == CMD_READ_SHARED) || (t.cmd == CMD_READ_UNIQUE)) begin
      if (t.owner != NoAgent) begin
        send_line(t.tid, owner_data_before, 1'b0);
        t.beats = 2;
      end else begin
        t.expect_words = memside[t.line];
        for (int word = 0; word < WordsPerLine; word++) begin
          t.expect_poison[word] = memside_poison[t.line][word];
        end
        t.expect_err = fill_fails(t.line);
        if (!own_line(t.line)) send_line(t.tid, memside[t.line], t.expect_err);
      end
    end else if (t.cmd == CMD_WRITE_BACK) begin
      send_line(t.tid, owner_data_before, 1'b0);
      t.beats = 2;
      if (own_line(t.line)) cmpl_expect.push_back(tid);
    end else if (((t.cmd == CMD_CLEAN_SHARED) || (t.cmd == CMD_CLEAN_INVALID) ||
                  (t.cmd == CMD_BACK_INVALIDATE)) && (t.owner != NoAgent)) begin
      send_line(t.tid, owner_data_before, 1'b0);
      t.beats = 2;
      if ((t.cmd != CMD_BACK_INVALIDATE) && own_line(t.line)) cmpl_expect.push_back(tid);
    end
    txns[tid] = t;
  endfunction

  // A line whose every fill fails is never installed anywhere
  function automatic bit fill_fails(longint unsigned line);
    return read_error.exists(line) && (read_error[line] != 0);
  endfunction

  function automatic void send_line(logic [TxnIdW-1:0] tid, line_words_t words, bit error);
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      bus_beat_t b;
      b = '0;
      b.valid = 1'b1;
      b.tid = tid;
      b.beat = beat[0];
      b.err = error;
      for (int word = 0; word < BeatWords; word++) begin
        b.data[word*64+:64] = words[beat*BeatWords+word];
      end
      tb_beats.push_back(b);

      // Beat 0 is presented at T+5 at the earliest and broadcast a cycle after it is taken
      tb_beat_due.push_back(txns[tid].t + 6 + beat);
    end
  endfunction

  function automatic void forget_extras(int tid);
    txn_snarf[tid] = '0;
    txn_victim_valid[tid] = 1'b0;
    txn_victim_line[tid] = 0;
  endfunction

  // Transaction done: the ID frees, the line is free for the next L1 transaction
  function automatic void finish(int tid);
    txns[tid].done = 1'b1;
    forget_extras(tid);
    tid_busy[tid] = 1'b0;
    tid_freed[tid] = cycle;
    if (txns[tid].src != MemAgent) line_busy[txns[tid].line] = 1'b0;
  endfunction

  // Check one bank beat against the transaction it answers
  function automatic void check_bank_beat(bus_beat_t b);
    txn_t t;
    t = txns[b.tid];
    if (!tid_busy[b.tid] || t.killed || t.done) begin
      fail($sformatf("bank beat %0d for transaction %0d, which expects none", b.beat, b.tid));
      return;
    end
    if (!((t.cmd == CMD_READ_SHARED) || (t.cmd == CMD_READ_UNIQUE)) || (t.owner != NoAgent)) begin
      fail($sformatf("bank beat for %s of line 0x%0x with owner %0d", t.cmd.name(), t.line,
                     t.owner));
      return;
    end
    if (b.beat != t.beats[0]) begin
      fail($sformatf("bank beat %0d of line 0x%0x out of order", b.beat, t.line));
    end
    if (b.err != t.expect_err) begin
      fail($sformatf("bank beat of line 0x%0x has err %0d, expected %0d", t.line, b.err,
                     t.expect_err));
    end
    if (!b.err) begin
      for (int word = 0; word < BeatWords; word++) begin
        int unsigned index;
        index = b.beat * BeatWords + word;
        if (b.poison[word] != t.expect_poison[index]) begin
          fail($sformatf("line 0x%0x word %0d poison %0d, expected %0d", t.line, index,
                         b.poison[word], t.expect_poison[index]));
        end
        if (!t.expect_poison[index] && (b.data[word*64+:64] !== t.expect_words[index])) begin
          fail($sformatf("line 0x%0x word %0d from the bank is 0x%016x, expected 0x%016x",
                         t.line, index, b.data[word*64+:64], t.expect_words[index]));
        end
      end
    end
    checks++;
    txns[b.tid].beats++;
    if (txns[b.tid].beats == BeatsPerLine) finish(b.tid);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fabric, L1s and AXI memory, one step a cycle

  task automatic reset_inputs();
    snoop = '0;
    commit = '0;
    req_ready = 1'b0;
    beat_ready = 1'b0;
    beat_bcast = '0;
    cmpl_ready = 1'b0;
    rd_ready = 1'b0;
    rd_beat = '0;
    wr_ready = 1'b0;
    wr_rsp = '0;
  endtask

  task automatic clear_state();
    snoop_queue.delete();
    window.delete();
    tb_beats.delete();
    tb_beat_due.delete();
    reads.delete();
    writes_done.delete();
    cmpl_expect.delete();
    line_at_axi.delete();
    bank_beat_pending = 1'b0;
    wr_open = 1'b0;
    for (int tid = 0; tid < TxnIds; tid++) begin
      tid_busy[tid] = 1'b0;
      forget_extras(tid);
    end
    for (int id = 0; id < 32; id++) rd_id_busy[id] = 1'b0;
    foreach (line_busy[line]) line_busy[line] = 1'b0;
    foreach (holders[line]) holders[line] = '0;
    foreach (notice_pending[agent]) notice_pending[agent] = -1;
    foreach (owner[line]) owner[line] = NoAgent;
    foreach (memside[line]) begin
      memside[line] = axi_words[line];
      for (int word = 0; word < WordsPerLine; word++) begin
        memside_poison[line][word] = axi_pois[line][word];
      end
    end
  endtask

  // Sample the bank's outputs at the rising edge
  task automatic sample();
    // Answers at T+3 and commits at T+4
    foreach (window[index]) begin
      int tid;
      tid = window[index];
      if (cycle == txns[tid].t + 3) begin
        if (!sresp.valid || (sresp.tid != txns[tid].tid) || sresp.shared || sresp.owner) begin
          fail($sformatf("answer to transaction %0d at T+3 is valid %0d ID %0d shared %0d owner %0d",
                         tid, sresp.valid, sresp.tid, sresp.shared, sresp.owner));
        end
        if (sresp.kill && !own_line(txns[tid].line)) begin
          fail($sformatf("bank %0d killed %s of line 0x%0x of another bank", Bank,
                         txns[tid].cmd.name(), txns[tid].line));
        end
        if (sresp.kill && (txns[tid].src == MemAgent)) begin
          fail($sformatf("bank killed its own BackInvalidate of line 0x%0x", txns[tid].line));
        end
        txns[tid].bank_kill = sresp.kill;
        if (sresp.kill) bank_kills++;
        if (sresp.kill && (txns[tid].src != MemAgent) && walk_holds(txns[tid].line)) walk_kills++;
      end
    end

    // Beats taken from the bank appear on the broadcast a cycle later
    if (bank_beat.valid && beat_ready) begin
      bank_beat_taken = bank_beat;
      bank_beat_pending = 1'b1;
      if (own_line(txns[bank_beat.tid].line)) check_bank_beat(bank_beat);
      else fail($sformatf("bank beat for line 0x%0x of another bank", txns[bank_beat.tid].line));
    end

    // Completions
    if (cmpl.valid && cmpl_ready) begin
      int found;
      found = -1;
      foreach (cmpl_expect[index]) begin
        if ((txns[cmpl_expect[index]].src == cmpl.dst) &&
            (txns[cmpl_expect[index]].src_tag == cmpl.src_tag)) begin
          found = index;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("completion to agent %0d tag %0d that nothing waits for", cmpl.dst,
                       cmpl.src_tag));
      end else begin
        txn_t t;
        t = txns[cmpl_expect[found]];
        if ((t.cmd != CMD_WRITE_BACK) && (!bresp_cycle.exists(t.line) || (bresp_cycle[t.line] < t.t)))
        begin
          fail($sformatf("%s of line 0x%0x completed before its AXI write response", t.cmd.name(),
                         t.line));
        end
        if ((t.cmd != CMD_WRITE_BACK) && !write_error.exists(t.line) &&
            (axi_words[t.line] != owner_data_at(t))) begin
          fail($sformatf("%s of line 0x%0x completed before memory held the line", t.cmd.name(),
                         t.line));
        end
        expect_cmpl_err(t, cmpl.err);
        cmpl_expect.delete(found);
        checks++;
        finish(t.tid);
      end
    end

    // BackInvalidate requests
    if (bank_req.valid && req_ready) begin
      int tid;
      tid = free_tid();
      if (bank_req.cmd != CMD_BACK_INVALIDATE) begin
        fail($sformatf("bank requests %s", bank_req.cmd.name()));
      end else if (!own_line(bank_req.line)) begin
        fail($sformatf("bank %0d BackInvalidates line 0x%0x of another bank", Bank, bank_req.line));
      end
      touch(bank_req.line);
      txns[tid] = '{tid: TxnIdW'(tid), src: MemAgent, src_tag: bank_req.src_tag,
                    cmd: CMD_BACK_INVALIDATE, line: bank_req.line, t: 0, tb_kill: 1'b0,
                    bank_kill: 1'b0, owner: NoAgent, done: 1'b0, killed: 1'b0, beats: 0,
                    expect_words: zero_line(), expect_poison: '{default: 1'b0}, expect_err: 1'b0, probe: 1'b0,
                    cancelled: 1'b0};
      tid_busy[tid] = 1'b1;
      snoop_queue.push_front(tid);
      binv_count++;
      binv_of[bank_req.line] = binv_of.exists(bank_req.line) ? binv_of[bank_req.line] + 1 : 1;
      last_binv_req = cycle;
    end

    // AXI read address, write beats
    if (rd_req.valid && rd_ready) begin
      axi_rd_t burst;
      if (rd_req.id[AxiIdW-1:3] != Bank) begin
        fail($sformatf("bank %0d reads with AXI ID %0d", Bank, rd_req.id));
      end
      if (rd_id_busy[rd_req.id]) fail($sformatf("AXI read ID %0d reused while busy", rd_req.id));
      if (line_at_axi.exists(rd_req.line)) begin
        fail($sformatf("AXI read of line 0x%0x while another burst to it is open", rd_req.line));
      end
      touch(rd_req.line);
      if (prior_holders.exists(rd_req.line) && (prior_holders[rd_req.line] != '0)) begin
        fail($sformatf("the L2 reads line 0x%0x from memory while L1s %b hold it", rd_req.line,
                       prior_holders[rd_req.line]));
      end
      rd_id_busy[rd_req.id] = 1'b1;
      line_at_axi[rd_req.line] = 1'b1;
      axi_reads_of[rd_req.line]++;
      burst.id = rd_req.id;
      burst.line = rd_req.line;
      burst.due = cycle + stim_range(StreamBench, axi_lat_hi, axi_lat_lo);
      burst.beat = 0;
      reads.push_back(burst);
    end
    if (wr_beat.valid && wr_ready) begin
      if (!wr_open) begin
        if (wr_beat.beat != 1'b0) fail("AXI write begins with beat 1");
        if (wr_beat.id[AxiIdW-1:3] != Bank) fail($sformatf("bank writes with AXI ID %0d", wr_beat.id));
        wr_open = 1'b1;
        wr_id = wr_beat.id;
        wr_line = wr_beat.line;
        wr_data0 = wr_beat.data;
        wr_pois0 = wr_beat.poison;
      end else begin
        axi_wr_t done;
        if ((wr_beat.beat != 1'b1) || (wr_beat.id != wr_id) || (wr_beat.line != wr_line)) begin
          fail("AXI write beat 1 does not follow beat 0 of its line");
        end
        wr_open = 1'b0;
        touch(wr_line);
        axi_writes++;
        axi_writes_of[wr_line] = axi_writes_of.exists(wr_line) ? axi_writes_of[wr_line] + 1 : 1;
        done.id = wr_id;
        done.line = wr_line;
        done.due = cycle + stim_range(StreamBench, axi_lat_hi / 2, 2);
        done.resp = write_error.exists(wr_line) ? write_error[wr_line] : 2'b00;
        if (done.resp == 2'b00) begin
          for (int word = 0; word < BeatWords; word++) begin
            axi_words[wr_line][word] = wr_data0[word*64+:64];
            axi_pois[wr_line][word] = wr_pois0[word];
            axi_words[wr_line][BeatWords+word] = wr_beat.data[word*64+:64];
            axi_pois[wr_line][BeatWords+word] = wr_beat.poison[word];
          end
        end
        writes_done.push_back(done);
      end
    end

    // Error events
    if (err.valid) err_seen.push_back(err);
  endtask

  // A line that an MSHR of the walk holds
  function automatic bit walk_holds(longint unsigned line);
    for (int m = 0; m < L2Mshrs; m++) begin
      if (u_dut.mshr_hold[m].valid && u_dut.mshr_hold[m].walk && (u_dut.mshr_hold[m].line == line))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic line_words_t owner_data_at(txn_t t);
    return memside[t.line];
  endfunction

  function automatic void expect_cmpl_err(txn_t t, logic error);
    logic want;
    want = write_error.exists(t.line) && (write_error[t.line] != 0);
    if ((t.cmd != CMD_WRITE_BACK) && (error != want)) begin
      fail($sformatf("completion of %s of line 0x%0x has err %0d, expected %0d", t.cmd.name(),
                     t.line, error, want));
    end
  endfunction

  // Drive the inputs for the next edge
  task automatic drive();
    int pick;
    snoop = '0;
    commit = '0;
    beat_bcast = '0;
    rd_beat = '0;
    wr_rsp = '0;

    // Commit or kill at T+4
    for (int index = window.size() - 1; index >= 0; index--) begin
      int tid;
      tid = window[index];
      if (cycle + 1 == txns[tid].t + 4) begin
        txn_t t;
        t = txns[tid];
        commit.valid = 1'b1;
        commit.tid = t.tid;
        commit.src = AgentW'(t.src);
        commit.src_tag = t.src_tag;
        commit.cmd = t.cmd;
        commit.line = LineAddrW'(t.line);
        commit.killed = t.bank_kill || t.tb_kill;
        commit.owner = (t.owner != NoAgent);
        commit.snarf = MaxCores'(txn_snarf[tid]);
        commit.victim_valid = txn_victim_valid[tid];
        commit.victim_line = LineAddrW'(txn_victim_line[tid]);
        commit.shared = (t.src < Agents) ? (holders[t.line] & ~(Agents'(1) << t.src)) != 0 :
            holders[t.line] != 0;
        window.delete(index);
        if (commit.killed) begin
          txns[tid].killed = 1'b1;
          forget_extras(tid);
          tid_busy[tid] = 1'b0;
          tid_freed[tid] = cycle;
          if ((t.src != MemAgent) && !t.probe) line_busy[t.line] = 1'b0;
          if ((t.src == MemAgent) && t.tb_kill) binv_killed++;
        end else begin
          line_words_t previous;
          previous = owner_data.exists(t.line) ? owner_data[t.line] : zero_line();
          prior_holders[t.line] = holders[t.line];
          apply_commit(tid);
          plan_data(tid, previous);
          if ((txns[tid].cmd != CMD_READ_SHARED) && (txns[tid].cmd != CMD_READ_UNIQUE) &&
              (txns[tid].beats == 0) && !cmpl_pending(tid)) begin
            finish(tid);
          end
        end
      end
    end

    // One broadcast a cycle, never two transactions to one line in the window
    for (int index = 0; index < snoop_queue.size(); index++) begin
      int tid;
      bit blocked;
      tid = snoop_queue[index];
      blocked = 1'b0;
      foreach (window[other]) if (txns[window[other]].line == txns[tid].line) blocked = 1'b1;
      if (blocked) continue;
      txns[tid].t = cycle + 1;
      txns[tid].owner = ((owner[txns[tid].line] != NoAgent) &&
                         (owner[txns[tid].line] != txns[tid].src)) ? owner[txns[tid].line] :
          NoAgent;
      if ((txns[tid].cmd == CMD_WRITE_BACK) || (txns[tid].cmd == CMD_UPGRADE) ||
          (txns[tid].cmd == CMD_MAKE_UNIQUE) || (txns[tid].cmd == CMD_MAKE_INVALID)) begin
        txns[tid].owner = NoAgent;
      end
      if ((txns[tid].cmd == CMD_CLEAN_SHARED) || (txns[tid].cmd == CMD_CLEAN_INVALID)) begin
        txns[tid].owner = owner[txns[tid].line];
      end
      if (txns[tid].src == MemAgent) begin
        txns[tid].owner = owner[txns[tid].line];
        txns[tid].tb_kill = line_busy[txns[tid].line] || chance(binv_kill_pct);
      end else begin
        txns[tid].tb_kill = chance(l1_kill_pct) || txns[tid].probe;
      end

      // The L1 kills a grant it no longer wants
      if (((txns[tid].cmd == CMD_WRITE_BACK) && (owner[txns[tid].line] != txns[tid].src)) ||
          ((txns[tid].cmd == CMD_UPGRADE) && !holders[txns[tid].line][txns[tid].src])) begin
        txns[tid].tb_kill = 1'b1;
        txns[tid].cancelled = 1'b1;
      end
      snoop.valid = 1'b1;
      snoop.tid = TxnIdW'(tid);
      snoop.src = AgentW'(txns[tid].src);
      snoop.src_tag = txns[tid].src_tag;
      snoop.cmd = txns[tid].cmd;
      snoop.line = LineAddrW'(txns[tid].line);
      window.push_back(tid);
      snoop_queue.delete(index);
      break;
    end

    // Beat broadcast: the bank's taken beat, else an L1's
    if (bank_beat_pending) begin
      beat_bcast = bank_beat_taken;
      bank_beat_pending = 1'b0;
    end else if ((tb_beats.size() > 0) && (tb_beat_due[0] <= cycle + 1)) begin
      void'(tb_beat_due.pop_front());
      beat_bcast = tb_beats.pop_front();
      if (beat_bcast.beat) begin
        if (!cmpl_pending(beat_bcast.tid)) finish(beat_bcast.tid);
      end
    end
    beat_ready = chance(ready_pct) && (tb_beats.size() == 0);

    // AXI read data, one beat a cycle
    pick = -1;
    foreach (reads[index]) begin
      if ((reads[index].due <= cycle) && !hold_reads) begin
        pick = index;
        break;
      end
    end
    if (pick >= 0) begin
      longint unsigned line;
      int unsigned beat;
      line = reads[pick].line;
      beat = reads[pick].beat;
      rd_beat.valid = 1'b1;
      rd_beat.id = reads[pick].id;
      rd_beat.beat = beat[0];
      rd_beat.resp = read_error.exists(line) ? read_error[line] : 2'b00;
      for (int word = 0; word < BeatWords; word++) begin
        rd_beat.data[word*64+:64] = axi_words[line][beat*BeatWords+word];
        rd_beat.poison[word] = axi_pois[line][beat*BeatWords+word] ||
            (read_poison.exists(line) && read_poison[line] && (word == 1));
      end
      reads[pick].beat++;
      if (reads[pick].beat == BeatsPerLine) begin
        rd_id_busy[reads[pick].id] = 1'b0;
        line_at_axi.delete(line);
        reads.delete(pick);
      end
    end

    // AXI write responses
    foreach (writes_done[index]) begin
      if (writes_done[index].due <= cycle) begin
        wr_rsp.valid = 1'b1;
        wr_rsp.id = writes_done[index].id;
        wr_rsp.resp = writes_done[index].resp;
        bresp_cycle[writes_done[index].line] = cycle + 1;
        writes_done.delete(index);
        break;
      end
    end

    req_ready = chance(50) && !hold_requests;
    cmpl_ready = chance(ready_pct);
    rd_ready = chance(ready_pct);
    wr_ready = chance(ready_pct);
  endtask

  function automatic bit cmpl_pending(int tid);
    foreach (cmpl_expect[index]) if (cmpl_expect[index] == tid) return 1'b1;
    return 1'b0;
  endfunction

  initial begin
    reset_inputs();
    forever begin
      @(posedge clk);
      if (rst_n && !in_reset) sample();
      @(negedge clk);
      if (rst_n && !in_reset) drive();
      else reset_inputs();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers

  task automatic do_reset();
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    reset_inputs();
    repeat (3) @(posedge clk);
    clear_state();
    @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle + 1;
    in_reset = 1'b0;
  endtask

  task automatic wait_sweep();
    while (sweep) @(posedge clk);
  endtask

  // Issue one L1 transaction and retry it until it commits; returns its ID
  task automatic issue(int unsigned src, bus_cmd_e cmd, longint unsigned line,
                       output int tid_out, input bit retry = 1'b1, input bit wait_done = 1'b1,
                       input longint victim = -1, input bit [Agents-1:0] snarf = '0);
    int tid;
    int unsigned tries;
    touch(line);
    while (line_busy[line]) @(posedge clk);
    line_busy[line] = 1'b1;
    tries = 0;
    forever begin
      tid = free_tid();
      while (tid < 0) begin
        @(posedge clk);
        tid = free_tid();
      end
      txns[tid] = '{tid: TxnIdW'(tid), src: src, src_tag: SrcTagW'(stim_range(StreamAgent + src, 7)), cmd: cmd,
                    line: line, t: 0, tb_kill: 1'b0, bank_kill: 1'b0, owner: NoAgent,
                    done: 1'b0, killed: 1'b0, beats: 0, expect_words: zero_line(),
                    expect_poison: '{default: 1'b0}, expect_err: 1'b0, probe: 1'b0,
                    cancelled: 1'b0};
      if (cmd == CMD_WRITE_BACK) txns[tid].src_tag = SrcTagW'(SrcTagWbBase + stim_range(StreamAgent + src, 3));
      txn_snarf[tid] = snarf;
      txn_victim_valid[tid] = victim >= 0;
      txn_victim_line[tid] = (victim >= 0) ? longint'(victim) : 0;
      tid_busy[tid] = 1'b1;
      line_busy[line] = 1'b1;
      snoop_queue.push_back(tid);
      while (!txns[tid].done && !txns[tid].killed) @(posedge clk);
      if (txns[tid].done || !retry || txns[tid].cancelled) break;
      tries++;
      if (tries > 400) begin
        fail($sformatf("%s of line 0x%0x killed %0d times", cmd.name(), line, tries));
        break;
      end
      line_busy[line] = 1'b1;
      repeat (stim_range(StreamAgent + src, 6, 1)) @(posedge clk);
    end
    tid_out = tid;
    if (!wait_done) return;
  endtask

  // A transaction that its own L1 kills, to see the bank's kill bit without side effects
  task automatic probe(int unsigned src, bus_cmd_e cmd, longint unsigned line,
                       output bit bank_kill);
    int tid;
    touch(line);
    tid = free_tid();
    while (tid < 0) begin
      @(posedge clk);
      tid = free_tid();
    end
    txns[tid] = '{tid: TxnIdW'(tid), src: src, src_tag: SrcTagW'(7), cmd: cmd, line: line, t: 0,
                  tb_kill: 1'b1, bank_kill: 1'b0, owner: NoAgent, done: 1'b0, killed: 1'b0,
                  beats: 0, expect_words: zero_line(), expect_poison: '{default: 1'b0},
                  expect_err: 1'b0, probe: 1'b1, cancelled: 1'b0};
    tid_busy[tid] = 1'b1;
    snoop_queue.push_back(tid);
    while (!txns[tid].killed) @(posedge clk);
    bank_kill = txns[tid].bank_kill;
  endtask

  task automatic read_line(int unsigned src, longint unsigned line, bit unique_copy = 1'b0);
    int tid;
    issue(src, unique_copy ? CMD_READ_UNIQUE : CMD_READ_SHARED, line, tid);
  endtask

  task automatic expect_axi_reads(longint unsigned line, int unsigned count, string why);
    checks++;
    if (axi_reads_of[line] != count) begin
      fail($sformatf("%s: line 0x%0x read %0d times over AXI, expected %0d", why, line,
                     axi_reads_of[line], count));
    end
  endtask

  task automatic drain(int unsigned limit = 5000);
    longint start;
    start = cycle;
    while (((snoop_queue.size() > 0) || (window.size() > 0) || (tb_beats.size() > 0) ||
            (reads.size() > 0) || (writes_done.size() > 0) || (cmpl_expect.size() > 0) ||
            bank_req.valid || wr_beat.valid || rd_req.valid) && (cycle - start < limit)) begin
      @(posedge clk);
    end
    if (cycle - start >= limit) fail($sformatf("the bank did not go idle within %0d cycles", limit));
    repeat (20) @(posedge clk);
  endtask

  // Write every dirty line back and clean every line out, then compare AXI memory
  task automatic flush_all();
    longint unsigned lines[$];
    int tid;
    foreach (memside[line]) if (own_line(line)) lines.push_back(line);
    foreach (lines[index]) begin
      if (owner[lines[index]] != NoAgent) issue(owner[lines[index]], CMD_WRITE_BACK, lines[index], tid);
    end
    foreach (lines[index]) issue(0, CMD_CLEAN_INVALID, lines[index], tid);
    drain();
    foreach (lines[index]) begin
      longint unsigned line;
      line = lines[index];
      checks++;
      if (write_error.exists(line)) continue;
      for (int word = 0; word < WordsPerLine; word++) begin
        if (!memside_poison[line][word] && (axi_words[line][word] !== memside[line][word])) begin
          fail($sformatf("after cleaning everything, memory line 0x%0x word %0d is 0x%016x, expected 0x%016x",
                         line, word, axi_words[line][word], memside[line][word]));
          break;
        end
      end
    end
  endtask

  function automatic int unsigned errors_of(err_kind_e kind, longint unsigned line);
    int unsigned count;
    count = 0;
    foreach (err_seen[index]) begin
      if ((err_seen[index].kind == kind) && ((err_seen[index].addr >> OffsetW) == line)) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests

  // The sweep lasts 256 cycles and kills the bank's lines meanwhile; nothing hits after it
  task automatic test_sweep();
    longint rise;
    bit killed;
    int tid;
    for (int round = 0; round < 2; round++) begin
      do_reset();
      @(posedge clk);
      if (!sweep) fail("sweep output low in the first cycle after reset");
      probe(1, CMD_READ_SHARED, bank_line(9, 9), killed);
      checks++;
      if (!killed) fail("a read of the bank's line was not killed during the sweep");
      probe(1, CMD_READ_SHARED, bank_line(9, 9) ^ 1, killed);
      if (killed) fail("a read of another bank's line was killed during the sweep");
      fork
        begin
          read_line(0, bank_line(3, round), 1'b0);
        end
        begin
          while (sweep) @(posedge clk);
          rise = cycle;
        end
      join
      checks++;
      // Cycle 0 is the first after the release; sets 0 to 255 are written in cycles 0 to 255
      if ((rise - reset_release < L2SweepCycles) || (rise - reset_release > L2SweepCycles + 1)) begin
        fail($sformatf("sweep output fell %0d cycles after the reset, expected %0d", rise -
                       reset_release, L2SweepCycles));
      end
      if (bank_kills == 0) fail("no broadcast was killed during the sweep");
      for (int set = 0; set < 16; set++) begin
        longint unsigned line;
        line = bank_line(set * 17 % L2Sets, 5);
        read_line(1, line);
        expect_axi_reads(line, round + 1, "read after the sweep");
      end
      issue(2, CMD_READ_SHARED, bank_line(4, 0) ^ 1, tid);
    end
    drain();
  endtask

  // A hit presents beat 0 at T+5 when nothing else is going on
  task automatic test_hit_latency();
    longint unsigned line;
    int tid;
    ready_pct = 100;
    for (int round = 0; round < 8; round++) begin
      line = bank_line(20 + round, 1);
      read_line(0, line);
      drain();
      issue(1, CMD_READ_SHARED, line, tid);
      checks++;
      expect_axi_reads(line, 1, "second read of a line");
    end
    ready_pct = 80;
  endtask

  // Beat 0 timing of a hit, watched at the bank's output
  int unsigned hit_t5_seen;
  int unsigned hit_t5_other;
  always @(posedge clk) begin
    if (rst_n && bank_beat.valid && !bank_beat.beat && tid_busy[bank_beat.tid] &&
        (axi_reads_of.exists(txns[bank_beat.tid].line)) && !line_at_axi.exists(txns[bank_beat.tid].line) &&
        (test_name == "hit_latency") && (txns[bank_beat.tid].src == 1)) begin
      if (cycle == txns[bank_beat.tid].t + 5) hit_t5_seen++;
      else hit_t5_other++;
    end
  end

  // Nine misses at once: eight MSHRs, the ninth is killed until one frees
  task automatic test_mshr_full();
    bit killed;
    int unsigned kills_before;
    hold_reads = 1'b1;
    kills_before = bank_kills;
    for (int index = 0; index < 9; index++) begin
      automatic int slot = index;
      fork
        begin
          int tid;
          issue(slot % Agents, CMD_READ_SHARED, bank_line(40 + slot, 2), tid);
        end
      join_none
    end
    repeat (200) @(posedge clk);
    checks++;
    if (reads.size() != L2Mshrs) begin
      fail($sformatf("%0d AXI reads open with nine misses held, expected %0d", reads.size(), L2Mshrs));
    end
    if (bank_kills == kills_before) fail("the ninth miss was never killed");

    // A read of a line being filled is killed too (kill rule 2)
    probe(3, CMD_READ_SHARED, bank_line(41, 2), killed);
    checks++;
    if (!killed) fail("a read of a line being filled was not killed");
    repeat (20) @(posedge clk);
    hold_reads = 1'b0;
    wait fork;
    drain();
    for (int index = 0; index < 9; index++) expect_axi_reads(bank_line(40 + index, 2), 1, "miss");
  endtask

  // Sixteen lines held by L1s fill a set; more misses evict them by BackInvalidate
  task automatic test_back_invalidate(int unsigned set);
    int unsigned binv_before;
    int tid;
    binv_before = binv_count;
    for (int way = 0; way < L2Ways; way++) read_line(way % Agents, bank_line(set, way), way % 3 == 0);
    drain();
    axi_lat_lo = 60;
    axi_lat_hi = 80;
    for (int extra = 0; extra < 6; extra++) begin
      longint start;
      start = cycle;
      read_line(extra % Agents, bank_line(set, L2Ways + extra));
      checks++;
      if ((binv_count == binv_before + extra) || (last_binv_req < start)) begin
        fail($sformatf("miss %0d into a set full of L1 lines issued no BackInvalidate", extra));
      end else if (last_binv_req > start + 40) begin
        fail($sformatf("BackInvalidate came %0d cycles after the miss, not with its AXI read",
                       last_binv_req - start));
      end
    end
    axi_lat_lo = 4;
    axi_lat_hi = 40;
    drain();
  endtask

  // WriteBack, clean of a dirty L2 line, CBOs with an owner, MakeInvalid
  task automatic test_cbo();
    bit killed;
    int tid;
    for (int round = 0; round < 6; round++) begin
      longint unsigned line;
      line = bank_line(60 + round, 3);

      // Dirty in an L1, written back to the L2, cleaned out of the L2
      read_line(round % Agents, line, 1'b1);
      issue(round % Agents, CMD_WRITE_BACK, line, tid);
      drain();
      probe(3, CMD_CLEAN_SHARED, line, killed);
      checks++;
      if (!killed) fail($sformatf("cbo.clean of L2-dirty line 0x%0x was not killed", line));
      issue((round + 1) % Agents, round[0] ? CMD_CLEAN_INVALID : CMD_CLEAN_SHARED, line, tid);
      drain();
      checks++;
      if (axi_words[line] != memside[line]) fail($sformatf("clean of L2-dirty line 0x%0x left memory stale", line));

      // Dirty in an L1 and cleaned with the owner supplying
      read_line(round % Agents, line, 1'b1);
      issue((round + 2) % Agents, round[0] ? CMD_CLEAN_SHARED : CMD_CLEAN_INVALID, line, tid);
      drain();

      // MakeInvalid drops the L2 copy, dirty or not
      read_line((round + 2) % Agents, line, 1'b1);
      issue((round + 2) % Agents, CMD_WRITE_BACK, line, tid);
      issue((round + 3) % Agents, CMD_MAKE_INVALID, line, tid);
      read_line((round + 1) % Agents, line);
      drain();

      // MakeUnique of a missing line and an Upgrade
      issue(round % Agents, CMD_MAKE_UNIQUE, bank_line(70 + round, 3), tid);
      read_line((round + 1) % Agents, bank_line(70 + round, 3));
      issue((round + 1) % Agents, CMD_UPGRADE, bank_line(70 + round, 3), tid);
      issue((round + 1) % Agents, CMD_WRITE_BACK, bank_line(70 + round, 3), tid);
    end
    drain();
  endtask

  // An owner whose line waits as an unordered victim supplies a CleanShared and drops the line
  // without a WriteBack, so the L2 copy must hold the supplied data afterwards
  task automatic test_clean_victim();
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      int unsigned reads_before;
      int tid;
      line = bank_line(80 + round, 3);
      read_line(round % Agents, line, 1'b1);
      issue((round + 1) % Agents, CMD_CLEAN_SHARED, line, tid);
      drain();
      holders[line] = '0;
      owner[line] = NoAgent;
      reads_before = axi_reads_of[line];
      read_line((round + 2) % Agents, line);
      expect_axi_reads(line, reads_before, "read after a CleanShared cancelled the owner's victim");
    end
    drain();
  endtask

  // Fill errors reach both beats and install nothing; poison is kept; a write error reaches the
  // completion
  task automatic test_errors();
    int tid;
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = bank_line(90 + round, 4);
      touch(line);
      read_error[line] = round[0] ? 2'b11 : 2'b10;
      read_line(round % Agents, line);
      read_line((round + 1) % Agents, line);
      expect_axi_reads(line, 2, "read of a line whose fill failed");
      drain();
      // AXI errors are logged at the AXI port, not by the bank
      checks++;
      if (errors_of(round[0] ? ERR_AXI_RD_DECERR : ERR_AXI_RD_SLVERR, line) != 0) begin
        fail($sformatf("the bank logged failed fills of line 0x%0x %0d times", line,
                       errors_of(round[0] ? ERR_AXI_RD_DECERR : ERR_AXI_RD_SLVERR, line)));
      end
      read_error.delete(line);
      holders[line] = '0;

      // Poison from RUSER is kept in the L2
      line = bank_line(100 + round, 4);
      touch(line);
      axi_pois[line][1] = 1'b1;
      memside_poison[line][1] = 1'b1;
      read_line(round % Agents, line);
      read_line((round + 1) % Agents, line);
      expect_axi_reads(line, 1, "poisoned line read twice");

      // A write error on a clean of a dirty line is logged and flagged in the completion
      line = bank_line(110 + round, 4);
      touch(line);
      write_error[line] = 2'b10;
      read_line(round % Agents, line, 1'b1);
      issue((round + 1) % Agents, CMD_CLEAN_INVALID, line, tid);
      drain();
      checks++;
      if (errors_of(ERR_AXI_WR_SLVERR, line) != 0) begin
        fail($sformatf("the bank logged the write error of line 0x%0x %0d times", line,
                       errors_of(ERR_AXI_WR_SLVERR, line)));
      end
    end
  endtask

  // Clean-eviction notices and snarfers in the random mix, and the line each L1's request
  // carries as its notice
  int unsigned notice_pct = 25;
  int unsigned snarf_pct = 15;
  longint      notice_pending[Agents] = '{default: -1};

  // A clean line of this bank that an L1 holds, other than the one it asks for, or -1
  function automatic longint clean_line_of(int unsigned agent, longint unsigned line);
    longint unsigned lines[$];
    foreach (holders[held]) begin
      if (own_line(held) && holders[held][agent] && (owner[held] != agent) && (held != line) &&
          !line_busy[held])
        lines.push_back(held);
    end
    if (lines.size() == 0) return -1;
    return longint'(lines[stim_range(StreamAgent + agent, lines.size() - 1)]);
  endfunction

  // Random transactions on a few crowded sets, with kills and backpressure
  task automatic test_random(int unsigned count);
    binv_kill_pct = 20;
    l1_kill_pct = 5;
    for (int agent = 0; agent < Agents; agent++) begin
      automatic int unsigned me = agent;
      fork
        begin
          for (int step = 0; step < count; step++) begin
            longint unsigned line;
            int unsigned pick;
            int tid;
            int unsigned slice;
            bit neighbour;
            bus_cmd_e cmd;
            bit skip;
            longint victim;
            bit [Agents-1:0] snarf;
            neighbour = stim_range(StreamAgent + me, 99) < 10;
            slice = stim_range(StreamAgent + me, 2);
            line = bank_line(slice, stim_range(StreamAgent + me, 23));
            if (neighbour) line ^= 1;
            touch(line);
            while (line_busy[line]) @(posedge clk);
            pick = stim_range(StreamAgent + me, 99);

            skip = 1'b0;

            // An L1 reads only lines it lacks, upgrades only lines it shares
            // The commit's owner bit counts the requester's own dirty line for a clean or flush
            if (owner[line] == me) begin
              if (pick < 60) cmd = CMD_WRITE_BACK;
              else if (pick < 80) cmd = CMD_CLEAN_SHARED;
              else cmd = CMD_CLEAN_INVALID;
            end else if (holders[line][me] && (pick < 75)) begin
              if (pick < 40) cmd = CMD_UPGRADE;
              else cmd = CMD_CLEAN_INVALID;
            end
            else if (pick < 55) cmd = CMD_READ_SHARED;
            else if (pick < 75) cmd = CMD_READ_UNIQUE;
            else if (pick < 83) cmd = CMD_CLEAN_SHARED;
            else if (pick < 90) cmd = CMD_CLEAN_INVALID;
            else if (pick < 94) cmd = CMD_MAKE_INVALID;
            else if (pick < 97) cmd = CMD_MAKE_UNIQUE;
            else if (!holders[line][me]) cmd = CMD_READ_SHARED;
            else skip = 1'b1;

            // A miss may evict a clean line of the L1, whose notice it carries, and a
            // ReadShared may be snarfed by L1s that lack the line
            victim = -1;
            snarf = '0;
            if (!skip &&
                ((cmd == CMD_READ_SHARED) || (cmd == CMD_READ_UNIQUE) || (cmd == CMD_MAKE_UNIQUE)))
            begin
              if (stim_range(StreamAgent + me, 99) < notice_pct) victim = clean_line_of(me, line);
              if (victim >= 0) begin
                holders[victim][me] = 1'b0;
                notice_pending[me] = victim;
              end
            end
            if (cmd == CMD_READ_SHARED) begin
              for (int agent = 0; agent < Agents; agent++) begin
                if ((agent != me) && !holders[line][agent] && (notice_pending[agent] != longint'(line)) &&
                    (stim_range(StreamAgent + me, 99) < snarf_pct)) begin
                  snarf[agent] = 1'b1;
                end
              end
            end
            if (!skip) issue(me, cmd, line, tid, 1'b1, 1'b1, victim, snarf);
            notice_pending[me] = -1;
            repeat (stim_range(StreamAgent + me, 3)) @(posedge clk);
          end
        end
      join_none
    end
    wait fork;
    drain();
    check_inclusion("random");
    binv_kill_pct = 0;
    l1_kill_pct = 0;
    $display("[%0d] random: %0d BackInvalidates, %0d killed by an L1, %0d bank kills", cycle,
             binv_count, binv_killed, bank_kills);
    $display("[%0d] random: %0d notices applied, %0d cancelled, %0d on MSHRs, %0d commits with snarfers",
             cycle, notices_applied, notices_cancelled, notices_on_victim + notices_on_fill,
             snarf_commits);
    if (binv_count == 0) fail("the random test issued no BackInvalidate");
  endtask

  // Reset with transactions in flight, then the sweep and a clean start
  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      fork
        test_random(40);
      join_none
      repeat (150 + stim_range(StreamTest, 200)) @(posedge clk);
      disable fork;
      $display("[%0d] reset %0d with %0d transactions queued or in the window", cycle, round,
               snoop_queue.size() + window.size());
      do_reset();
      wait_sweep();
      foreach (memside[line]) if (own_line(line)) line_busy[line] = 1'b0;
      for (int set = 0; set < 8; set++) begin
        longint unsigned line;
        int unsigned reads_before;
        line = bank_line(stim_range(StreamTest, 2), set);
        touch(line);
        reads_before = axi_reads_of[line];
        read_line(0, line);
        expect_axi_reads(line, reads_before + 1, "read after a reset");
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Maintenance walk

  // Done pulses, and walk passes that retry on a way held by an MSHR of core traffic
  always @(posedge clk) begin
    if (rst_n && maint_done) walk_dones++;
    if (rst_n && inj_done.valid) inj_dones++;
    if (rst_n && u_dut.walk_retry.valid) begin
      for (int m = 0; m < L2Mshrs; m++) begin
        if (u_dut.mshr_hold[m].valid && !u_dut.mshr_hold[m].walk &&
            (u_dut.mshr_hold[m].set == u_dut.walk_retry.set) &&
            (u_dut.mshr_hold[m].way == u_dut.walk_retry.way)) begin
          walk_miss_retries++;
        end
      end
    end
  end

  // Start a walk and wait for its done pulse
  // Without core traffic every AXI write open at the done pulse would be the walk's own
  task automatic run_walk(maint_op_e op, string what, bit quiet = 1'b1, longint limit = 60000);
    int unsigned dones_before;
    longint start;
    dones_before = walk_dones;
    @(negedge clk);
    maint = '0;
    maint.start = 1'b1;
    maint.op = op;
    @(negedge clk);
    maint.start = 1'b0;
    start = cycle;
    $display("[%0d] walk: %s started", cycle, what);
    while ((walk_dones == dones_before) && (cycle - start < limit)) @(posedge clk);
    checks++;
    if (walk_dones == dones_before) begin
      fail($sformatf("%s: no done pulse within %0d cycles", what, limit));
      return;
    end
    if (walk_dones != dones_before + 1)
      fail($sformatf("%s: %0d done pulses", what, walk_dones - dones_before));
    if (cycle - start < L2Sets * L2Ways) begin
      fail($sformatf("%s: done after %0d cycles, fewer than one a way", what, cycle - start));
    end
    if (quiet && (wr_open || (writes_done.size() != 0)))
      fail($sformatf("%s: done before every write was acknowledged", what));
    $display("[%0d] walk: %s done in %0d cycles", cycle, what, cycle - start);
  endtask

  // Lines of one set in each state the walk meets: clean and held by an L1, clean and silently
  // dropped by its L1, dirty in the L2, dirty in an L1
  typedef struct {
    longint unsigned held;
    longint unsigned dropped;
    longint unsigned l2_dirty;
    longint unsigned l1_dirty;
  } walk_lines_t;

  // An L2-dirty line in the last set keeps an MSHR of the walk busy past its last position
  task automatic dirty_last_set(int unsigned tag, output longint unsigned line);
    int tid;
    line = bank_line(L2Sets - 1, tag);
    read_line(2, line, 1'b1);
    issue(2, CMD_WRITE_BACK, line, tid);
    drain();
  endtask

  task automatic setup_walk_lines(int unsigned set, output walk_lines_t lines);
    int tid;
    lines.held = bank_line(set, 0);
    lines.dropped = bank_line(set, 1);
    lines.l2_dirty = bank_line(set, 2);
    lines.l1_dirty = bank_line(set, 3);
    read_line(0, lines.held);
    read_line(1, lines.dropped);
    holders[lines.dropped] = '0;
    read_line(2, lines.l2_dirty, 1'b1);
    issue(2, CMD_WRITE_BACK, lines.l2_dirty, tid);
    read_line(3, lines.l1_dirty, 1'b1);
    drain();
  endtask

  function automatic int unsigned count_of(int unsigned counts[longint unsigned],
                                           longint unsigned line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  // Each operation on clean, dirty, L1-held and empty ways, checked against the specification
  task automatic test_walk_ops();
    walk_lines_t lines;
    longint unsigned all[$];
    longint unsigned last;
    int unsigned binv_before;
    int unsigned writes_before;
    int unsigned reads_before[5];
    line_words_t l1_memory_before;

    // CLEAN writes only the L2-dirty lines, removes nothing and sends no BackInvalidate
    setup_walk_lines(130, lines);
    dirty_last_set(30, last);
    all = '{lines.held, lines.dropped, lines.l2_dirty, lines.l1_dirty};
    binv_before = binv_count;
    writes_before = axi_writes;
    l1_memory_before = axi_words[lines.l1_dirty];
    run_walk(MAINT_CLEAN, "clean");
    checks++;
    if (binv_count != binv_before)
      fail($sformatf("clean walk sent %0d BackInvalidates", binv_count - binv_before));
    if (axi_writes != writes_before + 2)
      fail($sformatf("clean walk made %0d AXI writes, expected 2", axi_writes - writes_before));
    if (count_of(axi_writes_of, lines.l2_dirty) != 1)
      fail("clean walk did not write the L2-dirty line");
    if (count_of(axi_writes_of, last) != 1) fail("clean walk did not write the last set's dirty line");
    if (axi_words[lines.l2_dirty] != memside[lines.l2_dirty])
      fail("clean walk left the L2-dirty line stale in memory");
    if (axi_words[lines.l1_dirty] != l1_memory_before) fail("clean walk wrote the line an L1 owns");
    if ((holders[lines.held] != 4'b0001) || (owner[lines.l1_dirty] != 3))
      fail("clean walk changed the L1 copies");
    foreach (all[index]) reads_before[index] = axi_reads_of[all[index]];
    read_line(1, lines.held);
    read_line(0, lines.dropped);
    read_line(3, lines.l2_dirty);
    expect_axi_reads(lines.held, reads_before[0], "hit after a clean walk");
    expect_axi_reads(lines.dropped, reads_before[1], "hit after a clean walk");
    expect_axi_reads(lines.l2_dirty, reads_before[2], "hit after a clean walk");
    drain();

    // FLUSH removes every line, writing dirty data from the L2 or from the L1 owner. Only lines
    // with presence get a BackInvalidate, and an L1's WriteBack cleared its bit.
    setup_walk_lines(134, lines);
    dirty_last_set(31, last);
    all = '{lines.held, lines.dropped, lines.l2_dirty, lines.l1_dirty, last};
    foreach (all[index]) binv_of[all[index]] = 0;
    foreach (all[index]) axi_writes_of[all[index]] = 0;
    run_walk(MAINT_FLUSH, "flush");
    foreach (all[index]) begin
      int unsigned want;
      want = ((all[index] == lines.l2_dirty) || (all[index] == last)) ? 0 : 1;
      checks++;
      if (count_of(binv_of, all[index]) != want) begin
        fail($sformatf("flush walk sent %0d BackInvalidates of line 0x%0x, expected %0d",
                       count_of(binv_of, all[index]), all[index], want));
      end
      if (holders[all[index]] != 0)
        fail($sformatf("line 0x%0x still in an L1 after a flush walk", all[index]));
    end
    if (count_of(axi_writes_of, lines.l2_dirty) != 1)
      fail("flush walk did not write the L2-dirty line once");
    if (count_of(axi_writes_of, lines.l1_dirty) != 1)
      fail("flush walk did not write the L1 owner's data once");
    if (count_of(axi_writes_of, last) != 1) fail("flush walk did not write the last set's dirty line once");
    if (count_of(axi_writes_of, lines.held) + count_of(axi_writes_of, lines.dropped) != 0) begin
      fail("flush walk wrote a clean line");
    end
    foreach (memside[line]) begin
      checks++;
      if (own_line(line) && !write_error.exists(line) && (axi_words[line] != memside[line])) begin
        fail($sformatf("memory line 0x%0x stale after a flush walk", line));
      end
    end
    foreach (all[index]) reads_before[index] = axi_reads_of[all[index]];
    foreach (all[index]) read_line(index % Agents, all[index]);
    foreach (all[index])
      expect_axi_reads(all[index], reads_before[index] + 1, "read after a flush walk");
    drain();

    // INVALIDATE removes every line and writes nothing; the model forgets the dirty data
    setup_walk_lines(138, lines);
    all = '{lines.held, lines.dropped, lines.l2_dirty, lines.l1_dirty};
    foreach (all[index]) binv_of[all[index]] = 0;
    writes_before = axi_writes;
    run_walk(MAINT_INVALIDATE, "invalidate");
    checks++;
    if (axi_writes != writes_before)
      fail($sformatf("invalidate walk made %0d AXI writes", axi_writes - writes_before));
    foreach (all[index]) begin
      int unsigned want;
      want = (all[index] == lines.l2_dirty) ? 0 : 1;
      if (count_of(binv_of, all[index]) != want) begin
        fail($sformatf("invalidate walk sent %0d BackInvalidates of line 0x%0x, expected %0d",
                       count_of(binv_of, all[index]), all[index], want));
      end
    end
    foreach (memside[line]) begin
      memside[line] = axi_words[line];
      for (int word = 0; word < WordsPerLine; word++)
      memside_poison[line][word] = axi_pois[line][word];
    end
    foreach (all[index]) reads_before[index] = axi_reads_of[all[index]];
    foreach (all[index]) read_line(index % Agents, all[index]);
    foreach (all[index])
      expect_axi_reads(all[index], reads_before[index] + 1, "read after an invalidate walk");
    drain();

    // An empty bank: a flush finds nothing to do
    run_walk(MAINT_INVALIDATE, "invalidate to empty the bank");
    binv_before   = binv_count;
    writes_before = axi_writes;
    run_walk(MAINT_FLUSH, "flush of an empty bank");
    checks++;
    if ((binv_count != binv_before) || (axi_writes != writes_before))
      fail("flush of an empty bank sent requests");
    foreach (memside[line]) begin
      memside[line] = axi_words[line];
      for (int word = 0; word < WordsPerLine; word++)
      memside_poison[line][word] = axi_pois[line][word];
    end
  endtask

  // A flush walk reaches ways that misses hold: it waits for each fill, then removes the line
  task automatic test_walk_miss();
    longint unsigned misses[4];
    int unsigned reads_before[4];
    int unsigned retries_before;
    retries_before = walk_miss_retries;
    hold_reads = 1'b1;
    for (int index = 0; index < 4; index++) begin
      automatic int slot = index;
      misses[index] = bank_line(index / 2, 40 + index);
      touch(misses[index]);
      binv_of[misses[index]] = 0;
      fork
        read_line(slot, misses[slot]);
      join_none
    end
    repeat (60) @(posedge clk);
    fork
      run_walk(MAINT_FLUSH, "flush over held misses");
      begin
        repeat (400) @(posedge clk);
        hold_reads = 1'b0;
      end
    join
    wait fork;
    drain();
    checks++;
    if (walk_miss_retries == retries_before) fail("the walk never met a way held by a miss");
    foreach (misses[index]) begin
      checks++;
      if (count_of(binv_of, misses[index]) != 1) begin
        fail($sformatf("line 0x%0x filled before the walk reached it got %0d BackInvalidates",
                       misses[index], count_of(binv_of, misses[index])));
      end
      if (holders[misses[index]] != 0)
        fail($sformatf("line 0x%0x still in an L1 after the flush walk", misses[index]));
      reads_before[index] = axi_reads_of[misses[index]];
      read_line(index, misses[index]);
      expect_axi_reads(misses[index], reads_before[index] + 1, "read after the flush walk");
    end
    $display("[%0d] walk: %0d retries on ways held by misses", cycle,
             walk_miss_retries - retries_before);
    drain();
  endtask

  // Flush and clean walks under random traffic on the first sets; data checks run throughout
  task automatic test_walk_traffic();
    int unsigned kills_before;
    kills_before = walk_kills;
    fork
      test_random(300);
      begin
        repeat (200) @(posedge clk);
        run_walk(MAINT_FLUSH, "flush under traffic", 1'b0);
        run_walk(MAINT_CLEAN, "clean under traffic", 1'b0);
      end
    join
    drain();
    $display("[%0d] walk: %0d core transactions killed on lines the walk held", cycle,
             walk_kills - kills_before);
  endtask

  // Reads of lines that a flush walk holds for their BackInvalidates are killed, then refetch
  task automatic test_walk_meets_read();
    longint unsigned lines[4];
    int unsigned reads_before[4];
    int unsigned kills_before;
    bit killed;
    kills_before = walk_kills;
    for (int index = 0; index < 4; index++) begin
      lines[index] = bank_line(3, 50 + index);
      read_line(index, lines[index]);
    end
    drain();
    hold_requests = 1'b1;
    fork
      run_walk(MAINT_FLUSH, "flush meeting reads");
      begin
        repeat (200) @(posedge clk);
        foreach (lines[index]) begin
          probe((index + 1) % Agents, CMD_READ_SHARED, lines[index], killed);
          checks++;
          if (!killed) fail($sformatf("read of line 0x%0x held by the walk was not killed", lines[index]));
        end
        hold_requests = 1'b0;
      end
    join
    checks++;
    if (walk_kills < kills_before + 4) fail("reads did not meet lines held by the walk");
    foreach (lines[index]) begin
      reads_before[index] = axi_reads_of[lines[index]];
      read_line((index + 1) % Agents, lines[index]);
      expect_axi_reads(lines[index], reads_before[index] + 1, "read after the walk removed the line");
    end
    drain();
  endtask

  // A reset in mid-walk: no done pulse afterwards, and the next walk runs to its end
  task automatic test_walk_reset();
    walk_lines_t lines;
    int unsigned dones_before;
    for (int round = 0; round < 2; round++) begin
      setup_walk_lines(150 + round * 4, lines);
      dones_before = walk_dones;
      @(negedge clk);
      maint = '0;
      maint.start = 1'b1;
      maint.op = round[0] ? MAINT_INVALIDATE : MAINT_FLUSH;
      @(negedge clk);
      maint.start = 1'b0;
      repeat (100 + stim_range(StreamTest, 2000)) @(posedge clk);
      $display("[%0d] walk: reset %0d in mid-walk", cycle, round);
      do_reset();
      wait_sweep();
      foreach (memside[line]) if (own_line(line)) line_busy[line] = 1'b0;
      repeat (5000) @(posedge clk);
      checks++;
      if (walk_dones != dones_before) fail("done pulse after a reset in mid-walk");
      setup_walk_lines(151 + round * 4, lines);
      run_walk(MAINT_CLEAN, "clean after a reset");
    end
  endtask

  // A corrected error found by a cleaning read is written back, so a later hit logs nothing
  task automatic test_clean_scrub();
    for (int round = 0; round < 2; round++) begin
      longint unsigned line;
      int unsigned injections_before;
      int tid;
      line = bank_line(200 + round, 0);
      read_line(0, line, 1'b1);
      drain();
      injections_before = inj_dones;
      @(negedge clk);
      inj.arm  = 1'b1;
      inj.word = WordSelW'(2 + round);
      inj.flip = CodeW'(1) << (5 + round);
      issue(0, CMD_WRITE_BACK, line, tid);
      while (inj_dones == injections_before) @(posedge clk);
      @(negedge clk);
      inj = '0;
      drain();
      if (round == 0) begin
        issue(1, CMD_CLEAN_SHARED, line, tid);
      end else begin
        run_walk(MAINT_CLEAN, "clean of a line with a corrected word");
      end
      drain();
      checks++;
      if (axi_words[line] != memside[line])
        fail($sformatf("cleaned line 0x%0x reached memory uncorrected", line));
      read_line(2, line);
      read_line(3, line);
      drain();
      checks++;
      if (errors_of(ERR_ECC_CORR, line) != 1) begin
        fail($sformatf("corrected word of line 0x%0x logged %0d times after a %s, expected once",
                       line, errors_of(ERR_ECC_CORR, line),
                       (round == 0) ? "cbo.clean" : "clean walk"));
      end
    end
  endtask

  `include "tb_l2_bank_rsv.svh"
  `include "tb_l2_bank_presence.svh"

  task automatic finish_phase(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  initial begin
    int unsigned errors_before;
    maint = '0;
    inj = '0;
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    in_reset = 1'b1;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    cycle_limit = default_cycle_limit(test_name);
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    repeat (4) @(posedge clk);
    clear_state();
    @(negedge clk);
    rst_n = 1'b1;
    reset_release = cycle + 1;
    in_reset = 1'b0;
    $display("L2 bank %0d test %s", Bank, test_name);

    errors_before = errors;
    test_sweep();
    finish_phase("sweep", errors_before);
    if ((test_name == "all") || (test_name == "directed")) begin
      errors_before = errors;
      test_name = "hit_latency";
      test_hit_latency();
      test_name = "directed";
      checks++;
      if ((hit_t5_seen == 0) || (hit_t5_other > 0)) begin
        fail($sformatf("hit beat 0 at T+5 in %0d reads, later in %0d", hit_t5_seen, hit_t5_other));
      end
      finish_phase("hit_latency", errors_before);
      errors_before = errors;
      test_mshr_full();
      finish_phase("mshr_full", errors_before);
      errors_before = errors;
      test_back_invalidate(120);
      test_back_invalidate(121);
      finish_phase("back_invalidate", errors_before);
      errors_before = errors;
      test_cbo();
      finish_phase("cbo", errors_before);
      errors_before = errors;
      test_clean_victim();
      finish_phase("clean_victim", errors_before);
      errors_before = errors;
      test_errors();
      finish_phase("errors", errors_before);
    end
    if ((test_name == "all") || (test_name == "random")) begin
      errors_before = errors;
      test_random(300);
      finish_phase("random", errors_before);
    end
    if ((test_name == "all") || (test_name == "reset")) begin
      errors_before = errors;
      test_reset_mid();
      finish_phase("reset", errors_before);
    end
    if (test_name == "rsv_return") begin
      errors_before = errors;
      test_rsv_return();
      finish_phase("rsv_return", errors_before);
    end
    if (test_name == "presence") begin
      test_presence();
    end
    if (test_name == "rsv_stale") begin
      errors_before = errors;
      test_rsv_stale();
      finish_phase("rsv_stale", errors_before);
    end
    if ((test_name == "all") || (test_name == "walk")) begin
      errors_before = errors;
      test_walk_ops();
      finish_phase("walk_ops", errors_before);
      errors_before = errors;
      test_walk_miss();
      finish_phase("walk_miss", errors_before);
      errors_before = errors;
      test_clean_scrub();
      finish_phase("clean_scrub", errors_before);
      errors_before = errors;
      test_walk_meets_read();
      finish_phase("walk_meets_read", errors_before);
      errors_before = errors;
      test_walk_traffic();
      finish_phase("walk_traffic", errors_before);
      errors_before = errors;
      test_walk_reset();
      finish_phase("walk_reset", errors_before);
    end
    errors_before = errors;
    flush_all();
    finish_phase("memory", errors_before);
    $display("L2 bank: %0d checks, %0d BackInvalidates, %0d bank kills", checks, binv_count,
             bank_kills);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("L2 bank tests failed");
    $finish;
  end

  // Stop a hung run, with what is still open
  longint last_done;
  always @(posedge clk) begin
    if (!rst_n || ((snoop_queue.size() == 0) && (window.size() == 0) && (cmpl_expect.size() == 0)))
      last_done = cycle;
    if (cycle - last_done > 20000) begin
      foreach (cmpl_expect[index]) begin
        $display("  waiting for the completion of %s of line 0x%0x by agent %0d tag %0d",
                 txns[cmpl_expect[index]].cmd.name(), txns[cmpl_expect[index]].line,
                 txns[cmpl_expect[index]].src, txns[cmpl_expect[index]].src_tag);
      end
      foreach (snoop_queue[index]) begin
        $display("  queued: %s of line 0x%0x", txns[snoop_queue[index]].cmd.name(),
                 txns[snoop_queue[index]].line);
      end
      $display("  %0d AXI reads and %0d write responses open, %0d L1 beats queued", reads.size(),
               writes_done.size(), tb_beats.size());
      stop_run("watchdog: nothing finished for 20000 cycles");
    end
  end

  // Passing runs end below 10000 cycles
  function automatic longint default_cycle_limit(string name);
    case (name)
      "directed", "random": return 50000;
      "reset": return 25000;
      "walk": return 400000;
      "presence": return 100000;
      default: return 120000;
    endcase
  endfunction

  // End a run that goes on too long or keeps failing
  // A faulty bank can leave the bench waiting with nothing open, so the idle watchdog never fires.
  always @(posedge clk) begin
    if (cycle >= cycle_limit) begin
      stop_run($sformatf("watchdog: cycle limit of %0d reached", cycle_limit));
    end else if (errors >= ErrorLimit) begin
      stop_run($sformatf("stopped after %0d errors", errors));
    end
  end

  // Count the open phase as failed and print the summary line
  task automatic stop_run(string reason);
    $display("[%0d] %s", cycle, reason);
    $display("L2 bank: %0d checks, %0d BackInvalidates, %0d bank kills", checks, binv_count,
             bank_kills);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "[%0d] %s", cycle, reason);
  endtask

endmodule
