// Memory port unit testbench

module tb_mem_port;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_dv_pkg::*;

  localparam int unsigned LinePool    = 96;
  localparam int unsigned WatchLimit  = 200000;
  localparam int unsigned ReadSlots   = 32;


  // One transaction as the bus model sees it
  typedef struct {
    bit                   active;
    bus_cmd_e             cmd;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    logic [LineAddrW-1:0] line;
    int unsigned          pool_index;
    bit                   other_kill;
    bit                   owner;
    longint               issued;
    int unsigned          read_count;
  } txn_t;

  // Line data sent by a supplying L1
  typedef struct {
    logic [TxnIdW-1:0]    tid;
    logic [LineAddrW-1:0] line;
    logic [2*BeatW-1:0]   data;
    logic [7:0]           poison;
  } supply_t;

  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [2*BeatW-1:0]   data;
    logic [7:0]           poison;
    logic [TxnIdW-1:0]    tid;
  } write_exp_t;

  logic clk;
  logic rst_n;

  // Bus agent signals
  bus_req_t    mem_bus_req;
  bus_snoop_t  bus_snoop;
  bus_sresp_t  mem_bus_sresp;
  bus_commit_t bus_commit;
  bus_beat_t   mem_bus_beat;
  logic        bus_mem_beat_ready;
  bus_beat_t   bus_beat;
  bus_cmpl_t   mem_bus_cmpl;
  err_event_t  mem_regs_err;

  // AXI4 signals
  logic [AxiIdW-1:0]   awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0]          awlen;
  logic [2:0]          awsize;
  logic [1:0]          awburst;
  logic                awlock;
  logic [3:0]          awcache;
  logic [2:0]          awprot;
  logic [3:0]          awqos;
  logic                awvalid;
  logic                awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic                wlast;
  logic [AxiUserW-1:0] wuser;
  logic                wvalid;
  logic                wready;
  logic [AxiIdW-1:0]   bid;
  logic [1:0]          bresp;
  logic                bvalid;
  logic                bready;
  logic [AxiIdW-1:0]   arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0]          arlen;
  logic [2:0]          arsize;
  logic [1:0]          arburst;
  logic                arlock;
  logic [3:0]          arcache;
  logic [2:0]          arprot;
  logic [3:0]          arqos;
  logic                arvalid;
  logic                arready;
  logic [AxiIdW-1:0]   rid;
  logic [AxiDataW-1:0] rdata;
  logic [1:0]          rresp;
  logic                rlast;
  logic [AxiUserW-1:0] ruser;
  logic                rvalid;
  logic                rready;
  axi_req_t            dut_axi_req;
  axi_rsp_t            dut_axi_rsp;

  // Bus model state
  txn_t                 txn[TxnIds];
  bit                   tid_busy[TxnIds];
  bit                   line_busy[LinePool];
  logic [LineAddrW-1:0] line_of_pool[LinePool];
  int                   bcast_tid[8];
  bit                   bcast_valid[8];
  int unsigned          rsv_at_bcast[8];
  int unsigned          held_seen[TxnIds];
  int                   retry_queue[$];
  longint               first_kill[TxnIds];
  supply_t              supply_queue[$];
  write_exp_t           write_exp[TxnIds];
  bit                   write_wait[TxnIds];
  bit                   read_wait[TxnIds];
  bit                   supply_second;
  supply_t              supply_current;
  bit                   mem_second;
  bit                   mem_beat0_seen[TxnIds];

  // Knobs
  bit                   traffic_on;
  int unsigned          issue_pct;
  int unsigned          owner_pct;
  int unsigned          kill_pct;
  bit                   retry_kills;
  int unsigned          drop_pct;
  int unsigned          error_line_pct;
  int unsigned          beat_ready_pct;

  // Counters
  int unsigned          reads_done;
  int unsigned          writes_done;
  int unsigned          dut_kills;
  int unsigned          hold_kills;
  int unsigned          rsv_made_count;
  int unsigned          rsv_left_count;
  int unsigned          dropped;
  int unsigned          rsv_taken;
  longint               rsv_wait_max;
  int unsigned          read_rsv;
  int unsigned          log_rd_expected;
  int unsigned          log_wr_expected;
  int unsigned          log_seen;
  int unsigned          issued;
  int unsigned          passed;
  int unsigned          failed;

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

  tsd_mem_port u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .mem_bus_req_o       (mem_bus_req),
    .bus_mem_grant_i     (1'b0),
    .bus_mem_snoop_i     (bus_snoop),
    .mem_bus_sresp_o     (mem_bus_sresp),
    .bus_mem_commit_i    (bus_commit),
    .mem_bus_beat_o      (mem_bus_beat),
    .bus_mem_beat_ready_i(bus_mem_beat_ready),
    .bus_mem_beat_i      (bus_beat),
    .mem_bus_cmpl_o      (mem_bus_cmpl),
    .mem_axi_req_o       (dut_axi_req),
    .axi_mem_rsp_i       (dut_axi_rsp),
    .mem_regs_err_o      (mem_regs_err)
  );

  // Flatten the AXI4 request for the checks
  assign awid    = dut_axi_req.aw.id;
  assign awaddr  = dut_axi_req.aw.addr;
  assign awlen   = dut_axi_req.aw.len;
  assign awsize  = dut_axi_req.aw.size;
  assign awburst = dut_axi_req.aw.burst;
  assign awlock  = dut_axi_req.aw.lock;
  assign awcache = dut_axi_req.aw.cache;
  assign awprot  = dut_axi_req.aw.prot;
  assign awqos   = dut_axi_req.aw.qos;
  assign awvalid = dut_axi_req.aw_valid;
  assign wdata   = dut_axi_req.w.data;
  assign wstrb   = dut_axi_req.w.strb;
  assign wlast   = dut_axi_req.w.last;
  assign wuser   = dut_axi_req.w.user;
  assign wvalid  = dut_axi_req.w_valid;
  assign bready  = dut_axi_req.b_ready;
  assign arid    = dut_axi_req.ar.id;
  assign araddr  = dut_axi_req.ar.addr;
  assign arlen   = dut_axi_req.ar.len;
  assign arsize  = dut_axi_req.ar.size;
  assign arburst = dut_axi_req.ar.burst;
  assign arlock  = dut_axi_req.ar.lock;
  assign arcache = dut_axi_req.ar.cache;
  assign arprot  = dut_axi_req.ar.prot;
  assign arqos   = dut_axi_req.ar.qos;
  assign arvalid = dut_axi_req.ar_valid;
  assign rready  = dut_axi_req.r_ready;

  // Gather the AXI4 response
  always_comb begin
    dut_axi_rsp.aw_ready = awready;
    dut_axi_rsp.w_ready  = wready;
    dut_axi_rsp.b.id     = bid;
    dut_axi_rsp.b.resp   = bresp;
    dut_axi_rsp.b_valid  = bvalid;
    dut_axi_rsp.ar_ready = arready;
    dut_axi_rsp.r.id     = rid;
    dut_axi_rsp.r.data   = rdata;
    dut_axi_rsp.r.resp   = rresp;
    dut_axi_rsp.r.last   = rlast;
    dut_axi_rsp.r.user   = ruser;
    dut_axi_rsp.r_valid  = rvalid;
  end

  tsd_axi_slave u_axi_slave (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .awid_i   (awid),
    .awaddr_i (awaddr),
    .awlen_i  (awlen),
    .awsize_i (awsize),
    .awburst_i(awburst),
    .awlock_i (awlock),
    .awcache_i(awcache),
    .awprot_i (awprot),
    .awqos_i  (awqos),
    .awvalid_i(awvalid),
    .awready_o(awready),
    .wdata_i  (wdata),
    .wstrb_i  (wstrb),
    .wlast_i  (wlast),
    .wuser_i  (wuser),
    .wvalid_i (wvalid),
    .wready_o (wready),
    .bid_o    (bid),
    .bresp_o  (bresp),
    .bvalid_o (bvalid),
    .bready_i (bready),
    .arid_i   (arid),
    .araddr_i (araddr),
    .arlen_i  (arlen),
    .arsize_i (arsize),
    .arburst_i(arburst),
    .arlock_i (arlock),
    .arcache_i(arcache),
    .arprot_i (arprot),
    .arqos_i  (arqos),
    .arvalid_i(arvalid),
    .arready_o(arready),
    .rid_o    (rid),
    .rdata_o  (rdata),
    .rresp_o  (rresp),
    .rlast_o  (rlast),
    .ruser_o  (ruser),
    .rvalid_o (rvalid),
    .rready_i (rready)
  );

  // ---------------------------------------------------------------------------------------------
  // Helpers

  // Print each new transaction with +stim_log, to compare runs
  bit stim_log;
  initial stim_log = $test$plusargs("stim_log");

  function automatic bit chance(int unsigned percent);
    return stim_range(StreamBench, 99) < percent;
  endfunction

  function automatic bit agent_waits(int agent);
    foreach (retry_queue[i]) begin
      if (retry_queue[i] / 8 == agent) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit moves_to_memory(bus_cmd_e cmd, bit owner);
    if (cmd == CMD_WRITE_BACK) return 1'b1;
    if ((cmd == CMD_CLEAN_SHARED) || (cmd == CMD_CLEAN_INVALID)) return owner;
    return 1'b0;
  endfunction

  function automatic bit is_read(bus_cmd_e cmd);
    return (cmd == CMD_READ_SHARED) || (cmd == CMD_READ_UNIQUE);
  endfunction

  // Line bases: plain, read-error, decode-error, poisoned and write-error regions
  function automatic logic [LineAddrW-1:0] pool_line(int unsigned index);
    longint unsigned base;
    unique case (index % 8)
      5: base = SlvErrBase;
      6: base = DecErrBase;
      7: base = (index % 16 == 7) ? PoisonBase : WrErrBase;
      default: base = SharedBase;
    endcase
    return LineAddrW'((base >> OffsetW) + index * 37);
  endfunction

  function automatic logic [2*BeatW-1:0] line_data(logic [LineAddrW-1:0] line);
    logic [2*BeatW-1:0] data;
    for (int word = 0; word < 2 * BeatWords; word++) begin
      data[word*64+:64] = memory_word({line, 3'(word)});
    end
    return data;
  endfunction

  // Release a transaction and its line
  // Keep what the broadcast saw. A read may be killed with a slot free only while the free slots
  // are held for reservations of other requesters, older ones for a held requester, or while an
  // older killed read of its L1 waits, which the bound checker holds to its rules.
  function automatic void note_broadcast(int slot, int tid);
    bcast_valid[slot]   = 1'b1;
    bcast_tid[slot]     = tid;
    rsv_at_bcast[slot]  = read_rsv;
  endfunction

  function automatic void retire(int tid);
    line_busy[txn[tid].pool_index] = 1'b0;
    tid_busy[tid]                  = 1'b0;
    txn[tid].active                = 1'b0;
  endfunction

  // Note how many slots a broadcast found held for other requesters' reservations
  always @(posedge clk) begin
    if (rst_n && bus_snoop.valid) begin
      held_seen[bus_snoop.tid] <= u_dut.rd_rsv_own_t ? int'(u_dut.rd_rsv_ahead) :
                                  u_dut.rd_rsv_wait_t ? ReadSlots : int'(u_dut.rd_rsv_holds);
      if (u_dut.rd_rsv_set_t) rsv_made_count++;
      if (u_dut.u_rd_rsv.ended != '0) rsv_left_count++;
      if (u_dut.rd_want_t && (u_dut.rd_free_q != '0)) hold_kills++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus model: broadcast, snoop answers, commit, response channel and completions

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_snoop          <= '0;
      bus_commit         <= '0;
      bus_beat           <= '0;
      bus_mem_beat_ready <= 1'b0;
      supply_second      = 1'b0;
      mem_second         = 1'b0;
      supply_queue.delete();
      read_rsv           = 0;
      retry_queue.delete();
      for (int t = 0; t < TxnIds; t++) begin
        tid_busy[t]       = 1'b0;
        txn[t].active     = 1'b0;
        write_wait[t]     = 1'b0;
        read_wait[t]      = 1'b0;
        first_kill[t]     = -1;
        mem_beat0_seen[t] = 1'b0;
      end
      for (int l = 0; l < LinePool; l++) begin
        line_busy[l] = 1'b0;
      end
      for (int s = 0; s < 8; s++) begin
        bcast_valid[s] = 1'b0;
      end
    end else begin
      int slot_now;
      int slot_answer;
      int slot_commit;
      bus_beat_t forward;
      bus_snoop_t snoop;
      bus_commit_t commit;

      slot_now    = int'(cycle % 8);
      slot_answer = int'((cycle + 4) % 8);
      slot_commit = int'((cycle + 4) % 8);
      forward     = '0;

      // Check the answer to the broadcast of three cycles ago
      if (bcast_valid[slot_answer]) begin
        int tid;
        tid = bcast_tid[slot_answer];
        if (!mem_bus_sresp.valid || (mem_bus_sresp.tid != TxnIdW'(tid))) begin
          fail($sformatf("no snoop answer for tid %0d", tid));
        end else if (mem_bus_sresp.kill) begin
          dut_kills++;
          if (!is_read(txn[tid].cmd) && !moves_to_memory(txn[tid].cmd, 1'b1)) begin
            fail($sformatf("kill of dataless tid %0d", tid));
          end
          if (is_read(txn[tid].cmd) && (rsv_at_bcast[slot_answer] < ReadSlots) &&
              (rsv_at_bcast[slot_answer] + held_seen[tid] < ReadSlots)) begin
            fail($sformatf("kill of read tid %0d with %0d reads reserved", tid,
                           rsv_at_bcast[slot_answer]));
          end
          // Drop a share of the killed reads as an MSHR that snarfs would
          if (retry_kills && is_read(txn[tid].cmd) && !txn[tid].other_kill &&
              chance(drop_pct)) begin
            txn[tid].other_kill = 1'b1;
            dropped++;
          end else if (retry_kills && is_read(txn[tid].cmd) && !txn[tid].other_kill) begin
            if (first_kill[tid] < 0) first_kill[tid] = cycle - 4;
            txn[tid].other_kill = 1'b1;
            retry_queue.push_back(tid);
          end else begin
            txn[tid].other_kill = 1'b1;
          end
        end else if (is_read(txn[tid].cmd) && u_dut.stage_q[2].rsv) begin
          rsv_taken++;
          if (first_kill[tid] >= 0 && (cycle - 4 - first_kill[tid] > rsv_wait_max)) begin
            rsv_wait_max = cycle - 4 - first_kill[tid];
          end
        end
      end

      // Commit the broadcast of four cycles ago
      commit = '0;
      if (bcast_valid[slot_commit]) begin
        int tid;
        tid               = bcast_tid[slot_commit];
        commit.valid      = 1'b1;
        commit.killed     = txn[tid].other_kill;
        commit.tid        = TxnIdW'(tid);
        commit.src        = txn[tid].src;
        commit.src_tag    = txn[tid].src_tag;
        commit.cmd        = txn[tid].cmd;
        commit.line       = txn[tid].line;
        commit.owner      = txn[tid].owner && !commit.killed;
        commit.shared     = commit.owner;
        bcast_valid[slot_commit] = 1'b0;
        if (is_read(txn[tid].cmd) && (commit.killed || commit.owner)) begin
          read_rsv--;
        end
        if (commit.killed && retry_kills && (retry_queue.size() > 0) &&
            (tid inside {retry_queue})) begin
          txn[tid].active = 1'b0;
        end else if (commit.killed) begin
          retire(tid);
        end else if (is_read(txn[tid].cmd) && !txn[tid].owner) begin
          read_wait[tid] = 1'b1;
        end else if (is_read(txn[tid].cmd) || moves_to_memory(txn[tid].cmd, txn[tid].owner)) begin
          supply_t supply;
          supply.tid  = TxnIdW'(tid);
          supply.line = txn[tid].line;
          for (int word = 0; word < 16; word++) begin
            supply.data[word*32+:32] = stim_word(StreamBench);
          end
          supply.poison = chance(20) ? 8'(stim_word(StreamBench)) : 8'h00;
          supply_queue.push_back(supply);
          if (moves_to_memory(txn[tid].cmd, txn[tid].owner)) begin
            write_exp[tid].line   = txn[tid].line;
            write_exp[tid].data   = supply.data;
            write_exp[tid].poison = supply.poison;
            write_exp[tid].tid    = TxnIdW'(tid);
            write_wait[tid]       = 1'b1;
          end
        end else begin
          retire(tid);
        end
      end
      bus_commit <= commit;

      // Take the memory port's beat, or send a supplier's
      if (mem_bus_beat.valid && bus_mem_beat_ready) begin
        int tid;
        logic [2*BeatW-1:0] expect_data;
        logic [1:0] resp;
        forward = mem_bus_beat;
        tid     = int'(mem_bus_beat.tid);
        if (!read_wait[tid]) begin
          fail($sformatf("memory beat for tid %0d that reads nothing", tid));
        end else begin
          resp        = read_resp_of({txn[tid].line, 6'h00});
          expect_data = line_data(txn[tid].line);
          if (mem_bus_beat.err != (resp != AxiOkay)) begin
            fail($sformatf("tid %0d beat %0d err %0d, expected %0d", tid, mem_bus_beat.beat,
                           mem_bus_beat.err, resp != AxiOkay));
          end
          if (mem_bus_beat.beat != mem_beat0_seen[tid]) begin
            fail($sformatf("tid %0d beats out of order", tid));
          end
          if ((resp == AxiOkay) &&
              (mem_bus_beat.data != expect_data[mem_bus_beat.beat*BeatW+:BeatW])) begin
            fail($sformatf("tid %0d beat %0d data mismatch", tid, mem_bus_beat.beat));
          end
          // Check poison only on a line read without error, since an errored line is never
          // installed and either beat may carry the error alone.
          for (int word = 0; word < BeatWords; word++) begin
            bit poison;
            poison = read_poisoned({txn[tid].line, mem_bus_beat.beat, 2'(word)});
            if ((resp == AxiOkay) && (mem_bus_beat.poison[word] != poison)) begin
              fail($sformatf("tid %0d beat %0d word %0d poison %0d", tid, mem_bus_beat.beat,
                             word, mem_bus_beat.poison[word]));
            end
          end
          if (mem_bus_beat.beat) begin
            read_wait[tid]      = 1'b0;
            mem_beat0_seen[tid] = 1'b0;
            reads_done++;
            retire(tid);
          end else begin
            mem_beat0_seen[tid] = 1'b1;
            read_rsv--;
          end
        end
        mem_second = !mem_bus_beat.beat;
      end else if (mem_second) begin
        fail("memory port missed beat 1 right after beat 0");
        mem_second = 1'b0;
      end else if (supply_second || (supply_queue.size() != 0)) begin
        if (!supply_second) begin
          supply_current = supply_queue.pop_front();
        end
        forward.valid  = 1'b1;
        forward.tid    = supply_current.tid;
        forward.beat   = supply_second;
        forward.poison = supply_current.poison[supply_second*BeatWords+:BeatWords];
        forward.data   = supply_current.data[supply_second*BeatW+:BeatW];
        if (supply_second && !write_wait[supply_current.tid]) begin
          retire(supply_current.tid);
        end
        supply_second = !supply_second;
      end
      bus_beat <= forward;

      // Grant the memory port, always for beat 1
      bus_mem_beat_ready <= mem_second || (!supply_second && chance(beat_ready_pct));

      // Acknowledged writes must match what the supplier sent
      if (mem_bus_cmpl.valid) begin
        int found;
        found = -1;
        for (int t = 0; t < TxnIds; t++) begin
          if (write_wait[t] && (txn[t].src == mem_bus_cmpl.dst) &&
              (txn[t].src_tag == mem_bus_cmpl.src_tag)) begin
            found = t;
          end
        end
        if (found < 0) begin
          fail($sformatf("completion for agent %0d tag %0d matches no write", mem_bus_cmpl.dst,
                         mem_bus_cmpl.src_tag));
        end else begin
          logic [1:0] resp;
          resp = write_resp_of({write_exp[found].line, 6'h00});
          if (mem_bus_cmpl.err != (resp != AxiOkay)) begin
            fail($sformatf("completion err %0d for tid %0d", mem_bus_cmpl.err, found));
          end
          if (resp == AxiOkay) begin
            for (int word = 0; word < 2 * BeatWords; word++) begin
              longint unsigned index;
              index = {write_exp[found].line, 3'(word)};
              if (memory_word(index) != write_exp[found].data[word*64+:64]) begin
                fail($sformatf("tid %0d word %0d not written", found, word));
              end
              if (read_poisoned(index) !=
                  (write_exp[found].poison[word] || in_region(index << 3, PoisonBase))) begin
                fail($sformatf("tid %0d word %0d poison not written", found, word));
              end
            end
          end
          write_wait[found] = 1'b0;
          writes_done++;
          retire(found);
        end
      end

      // Broadcast a new transaction on a free line and ID
      snoop                = '0;
      bcast_valid[slot_now] = 1'b0;
      if ((traffic_on || (retry_queue.size() > 0)) && chance(issue_pct)) begin
        int tid;
        int pool;
        bit retry;
        tid   = -1;
        pool  = -1;
        retry = 1'b0;

        // Retry a killed read first, with its requester and line
        if ((retry_queue.size() > 0) && !txn[retry_queue[0]].active) begin
          tid   = retry_queue.pop_front();
          pool  = int'(txn[tid].pool_index);
          retry = 1'b1;
        end
        // Start no new request of an agent with a retry waiting, as the L1 bus port grants no
        // other entry twice while a killed request waits
        for (int tries = 0; traffic_on && (tid < 0) && (tries < 4); tries++) begin
          int pick;
          pick = int'(stim_range(StreamBench, TxnIds - 1));
          if (!tid_busy[pick] && !(retry_kills && agent_waits(pick / 8))) tid = pick;
        end
        for (int tries = 0; !retry && (tries < 4); tries++) begin
          int pick;
          pick = int'(stim_range(StreamBench, LinePool - 1));
          if (!line_busy[pick]) pool = pick;
        end
        if (retry) begin
          txn[tid].active     = 1'b1;
          txn[tid].other_kill = 1'b0;
          txn[tid].owner      = 1'b0;
          snoop.valid         = 1'b1;
          snoop.tid           = TxnIdW'(tid);
          snoop.src           = txn[tid].src;
          snoop.src_tag       = txn[tid].src_tag;
          snoop.cmd           = txn[tid].cmd;
          snoop.line          = txn[tid].line;
          note_broadcast(slot_now, tid);
          read_rsv++;
        end else if ((tid >= 0) && (pool >= 0)) begin
          int unsigned kind;
          bus_cmd_e cmd;
          kind = stim_range(StreamBench, 99);
          if (retry_kills) kind = kind % 35;
          if (kind < 35) cmd = CMD_READ_SHARED;
          else if (kind < 50) cmd = CMD_READ_UNIQUE;
          else if (kind < 75) cmd = CMD_WRITE_BACK;
          else if (kind < 82) cmd = CMD_CLEAN_SHARED;
          else if (kind < 89) cmd = CMD_CLEAN_INVALID;
          else if (kind < 93) cmd = CMD_UPGRADE;
          else if (kind < 97) cmd = CMD_MAKE_UNIQUE;
          else cmd = CMD_MAKE_INVALID;
          tid_busy[tid]         = 1'b1;
          line_busy[pool]       = 1'b1;
          txn[tid].active       = 1'b1;
          txn[tid].cmd          = cmd;
          txn[tid].src          = AgentW'(tid / 8);
          txn[tid].src_tag      = SrcTagW'(tid % 8 + (is_read(cmd) ? 0 : 8));
          txn[tid].line         = line_of_pool[pool];
          txn[tid].pool_index   = pool;
          txn[tid].other_kill   = chance(kill_pct);
          txn[tid].owner        = (cmd != CMD_WRITE_BACK) && chance(owner_pct);
          txn[tid].issued       = cycle;
          first_kill[tid]       = -1;
          snoop.valid           = 1'b1;
          snoop.tid             = TxnIdW'(tid);
          snoop.src             = txn[tid].src;
          snoop.src_tag         = txn[tid].src_tag;
          snoop.cmd             = cmd;
          snoop.line            = txn[tid].line;
          note_broadcast(slot_now, tid);
          if (is_read(cmd)) begin
            read_rsv++;
          end
          if (stim_log) begin
            $display("stim request %0d cycle %0d %s tid %0d line %h kill %0d owner %0d", issued,
                     cycle, cmd.name(), tid, txn[tid].line, txn[tid].other_kill, txn[tid].owner);
          end
          issued++;
        end
      end
      bus_snoop <= snoop;
    end
  end

  // Spread the line pool over the address regions
  initial begin
    for (int l = 0; l < LinePool; l++) begin
      line_of_pool[l] = pool_line(l);
    end
  end

  // Count error events against the erroneous lines seen; either beat of a line may carry it
  bit rd_beat_err[1 << AxiIdW];

  always @(posedge clk) begin
    if (rst_n && mem_regs_err.valid) begin
      log_seen++;
      if (mem_regs_err.src != AgentW'(MemAgent)) begin
        fail("error event with a wrong source");
      end
    end
    if (!rst_n) begin
      foreach (rd_beat_err[id]) rd_beat_err[id] = 1'b0;
    end else if (rvalid && rready) begin
      if (rlast) begin
        if (rd_beat_err[rid] || (rresp != AxiOkay)) log_rd_expected++;
        rd_beat_err[rid] = 1'b0;
      end else if (rresp != AxiOkay) begin
        rd_beat_err[rid] = 1'b1;
      end
    end
    if (rst_n && bvalid && bready && (bresp != AxiOkay)) begin
      log_wr_expected++;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tests

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int t = 0; t < TxnIds; t++) begin
        if (tid_busy[t]) busy = 1'b1;
      end
      waited++;
    end while (busy && (waited < limit));
    if (busy) fail("traffic did not drain");
  endtask

  task automatic finish_phase(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic run_traffic(input string name, input int unsigned count,
                             input int unsigned lat_min, input int unsigned lat_max);
    int unsigned errors_before;
    int unsigned start_reads;
    int unsigned start_writes;
    errors_before = errors;
    start_reads   = reads_done;
    start_writes  = writes_done;
    axi_lat_min   = lat_min;
    axi_lat_max   = lat_max;
    issued        = 0;
    traffic_on    = 1'b1;
    wait (issued >= count);
    traffic_on = 1'b0;
    wait_idle(WatchLimit);
    $display("[%0d] %s: %0d reads, %0d writes, %0d kills", cycle, name,
             reads_done - start_reads, writes_done - start_writes, dut_kills);
    finish_phase(name, errors_before);
  endtask

  initial begin
    int unsigned errors_before;
    passed         = 0;
    failed         = 0;
    traffic_on     = 1'b0;
    issue_pct      = 60;
    retry_kills    = 1'b0;
    drop_pct       = 0;
    owner_pct      = 15;
    kill_pct       = 10;
    beat_ready_pct = 70;
    axi_ready_pct  = 70;
    axi_gap_pct    = 20;
    axi_interleave = 1'b1;
    quiet          = 1'b1;

    // Start high and fall before the first clock edge, so the asynchronous resets see an edge
    // from a random start
    rst_n          = 1'b1;
    #0.5;
    reset_all();

    // Random traffic with errors, backpressure and interleaved read data
    run_traffic("random", 3000, 4, 80);

    // Slow memory so that every read slot fills and broadcasts are killed
    errors_before = errors;
    issue_pct = 100;
    kill_pct  = 0;
    owner_pct = 0;
    run_traffic("slots_full", 1500, 300, 400);
    if (dut_kills == 0) fail("no broadcast was killed with every slot busy");
    finish_phase("kills_seen", errors_before);

    // Slow memory with every killed read retried by its requester on its line
    errors_before  = errors;
    retry_kills    = 1'b1;
    hold_kills     = 0;
    rsv_made_count = 0;
    rsv_taken      = 0;
    rsv_wait_max   = 0;
    run_traffic("slot_reservation", 1500, 150, 250);
    retry_kills = 1'b0;
    $display("[%0d] slot_reservation: %0d reservations, %0d taken, %0d kills to hold a slot, ",
             cycle, rsv_made_count, rsv_taken, hold_kills,
             "longest wait of a reserved read %0d cycles, bound %0d", rsv_wait_max,
             tsd_bus_fabric_bound_pkg::mem_rsv_wait(250));
    if (rsv_taken == 0) fail("no reserved read took its slot");
    if (hold_kills == 0) fail("no read was killed to hold a slot");
    if (rsv_wait_max > tsd_bus_fabric_bound_pkg::mem_rsv_wait(250)) begin
      fail("a reserved read waited past the bound");
    end
    finish_phase("reservation_seen", errors_before);

    // The same with a share of the killed reads never retried, so that their reservations are
    // left behind and end at the later broadcasts of their agents
    errors_before  = errors;
    retry_kills    = 1'b1;
    drop_pct       = 20;
    rsv_left_count = 0;
    dropped        = 0;
    rsv_taken      = 0;
    rsv_wait_max   = 0;
    run_traffic("slot_reservation_left", 1500, 150, 250);
    retry_kills = 1'b0;
    drop_pct    = 0;
    $display("[%0d] slot_reservation_left: %0d reads dropped after a kill, %0d reservations %s",
             cycle, dropped, rsv_left_count, $sformatf(
             "ended at a later broadcast of their agent, %0d taken, longest wait %0d cycles",
             rsv_taken, rsv_wait_max));
    if (rsv_left_count == 0) fail("no reservation of a dropped read ended");
    if (rsv_taken == 0) fail("no reserved read took its slot");
    finish_phase("reservation_left", errors_before);

    // Fast memory with no backpressure
    issue_pct      = 80;
    kill_pct       = 10;
    owner_pct      = 15;
    beat_ready_pct = 100;
    axi_ready_pct  = 100;
    axi_gap_pct    = 0;
    run_traffic("no_backpressure", 2000, 2, 6);

    // Reset in mid-traffic, then traffic from the first cycle after it
    errors_before  = errors;
    beat_ready_pct = 70;
    axi_ready_pct  = 70;
    axi_gap_pct    = 20;
    traffic_on     = 1'b1;
    issued         = 0;
    wait (issued >= 200);
    @(negedge clk);
    rst_n      = 1'b0;
    traffic_on = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    log_seen        = 0;
    log_rd_expected = 0;
    log_wr_expected = 0;
    finish_phase("reset_mid_traffic", errors_before);
    run_traffic("after_reset", 1000, 4, 80);

    // Every error was logged once
    errors_before = errors;
    repeat (8) @(posedge clk);
    $display("[%0d] error events %0d, AXI errors %0d read %0d write", cycle, log_seen,
             log_rd_expected, log_wr_expected);
    if (log_seen != log_rd_expected + log_wr_expected) begin
      fail("error events do not match the AXI errors");
    end
    if ((log_rd_expected == 0) || (log_wr_expected == 0)) fail("no AXI errors were injected");
    finish_phase("error_log", errors_before);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("memory port tests failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #(20 * WatchLimit * 2);
    $fatal(1, "watchdog expired");
  end

endmodule
