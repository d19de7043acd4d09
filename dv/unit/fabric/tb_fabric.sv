// Bus fabric unit testbench

module tb_fabric;
  import tsd_pkg::*;
  import tb_fabric_pkg::*;
  import tsd_bus_fabric_bound_pkg::*;
  import tsd_stim_pkg::*;

  localparam int unsigned NumCores = 8;
  localparam int unsigned NumReq = NumCores + 1;
  localparam int unsigned MemIdx = NumCores;
  localparam int unsigned GrantBound = 7 + 5 * (NumCores - 1);
  localparam int unsigned WinnerCost = 5;
  localparam int unsigned BackInvalBound = 6;
  localparam int unsigned DrainLimit = 6000;
  localparam int unsigned IdLag = 3;
  localparam int unsigned StarveLimit = 2000;

  typedef struct {
    logic              valid;
    bus_snoop_t        snoop;
    int unsigned       src;
    logic [NumReq-1:0] kill;
    logic [NumReq-1:0] shared;
    logic [NumReq-1:0] owner;
    logic [NumReq-1:0] snarf;
    int                owner_agent;
    logic              order_kill;
    bus_req_t          granted;
  } decision_t;

  // A request recorded by the line order, one per L1
  typedef struct {
    logic                 valid;
    logic [LineAddrW-1:0] line;
    logic [SrcTagW-1:0]   src_tag;
    logic                 read_shared;
    longint unsigned      age;
    int unsigned          idle;
    logic [15:0]          seen;
  } order_rec_t;

  typedef struct {
    logic [AgentW-1:0]  src;
    logic [SrcTagW-1:0] src_tag;
    logic               needs_cmpl;
  } tid_info_t;

  // A data transaction in progress, held by its requester until the last beat or the
  // acknowledgment
  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    logic [TxnIdW-1:0]    tid;
    logic                 needs_cmpl;
  } held_t;

  logic                           clk;
  logic                           rst_n;

  // Fabric ports
  bus_req_t        [NumCores-1:0] l1_bus_req;
  logic            [NumCores-1:0] bus_l1_grant;
  bus_sresp_t      [NumCores-1:0] l1_bus_sresp;
  bus_beat_t       [NumCores-1:0] l1_bus_beat;
  logic            [NumCores-1:0] bus_l1_beat_ready;
  bus_req_t                       mem_bus_req;
  bus_req_t                       mem_bus_next;
  logic                           bus_mem_grant;
  bus_sresp_t                     mem_bus_sresp;
  bus_beat_t                      mem_bus_beat;
  logic                           bus_mem_beat_ready;
  bus_cmpl_t                      mem_bus_cmpl;
  bus_snoop_t                     bus_snoop;
  bus_commit_t                    bus_commit;
  bus_beat_t                      bus_beat;
  bus_cmpl_t                      bus_cmpl;

  // Agent side
  tb_knobs_t                      knobs;
  logic                           preload;
  logic                           junk;
  bus_req_t        [  NumReq-1:0] agent_req;
  bus_req_t        [  NumReq-1:0] agent_next;
  bus_beat_t       [  NumReq-1:0] agent_beat;
  bus_sresp_t      [  NumReq-1:0] agent_sresp;
  logic            [  NumReq-1:0] agent_grant;
  logic            [  NumReq-1:0] agent_ready;
  logic            [  NumReq-1:0] supply_push;
  logic            [  TxnIdW-1:0] supply_tid;
  logic            [  TxnIds-1:0] agent_selfkill     [  NumReq];
  logic            [  NumReq-1:0] agent_busy;
  int unsigned                    agent_errors       [  NumReq];
  int unsigned                    agent_grants       [  NumReq];
  int unsigned                    agent_kills        [  NumReq];
  int unsigned                    agent_beat_wait    [  NumReq];

  // Scoreboard state
  int unsigned                    errors;
  longint unsigned                cycle;
  int unsigned                    kill_rate;
  int unsigned                    owner_rate;
  int unsigned                    shared_rate;
  decision_t                      early_q            [       2];
  decision_t                      late_q             [       2];
  bus_snoop_t                     recent_q           [       $];
  bus_snoop_t                     order_q            [       $];
  logic                           id_busy            [  TxnIds];
  logic                           id_data            [  TxnIds];
  logic                           id_second          [  TxnIds];
  tid_info_t                      id_info            [  TxnIds];
  int unsigned                    busy_count;
  int unsigned                    busy_peak;
  logic            [     IdLag:0] full_history;
  bus_beat_t                      expect_beat;
  bus_cmpl_t                      cmpl_prev;
  bus_cmpl_t                      cmpl_drive;
  bus_cmpl_t                      cmpl_q             [       $];
  held_t                          held_q             [       $];
  int unsigned                    broadcasts;
  int unsigned                    commits;
  int unsigned                    kills;
  int unsigned                    frees;
  int unsigned                    beat_cycles;

  // Requests shown in the last cycles, to find the one each broadcast granted
  localparam int unsigned ReqHistory = 6;
  bus_req_t                       req_hist           [  NumReq][$];
  int unsigned                    snarf_rate;
  int unsigned                    notice_commits;
  int unsigned                    notice_kills;
  int unsigned                    snarf_commits;
  int unsigned                    snarf_own_masked;

  // Line order model, with the commit of this cycle kept until the records are stepped
  localparam int unsigned OrderIdleLimit = 2047;
  order_rec_t                     order_rec          [NumCores];
  longint unsigned                order_age;
  logic                           order_commit_seen;
  logic                           order_commit_conflict;
  logic            [  NumReq-1:0] order_commit_shared;
  int unsigned                    order_kills;
  int unsigned                    order_records;

  // Grant bound of killed requesters
  logic                           bound_run          [NumCores];
  longint unsigned                bound_start        [NumCores];
  int unsigned                    bound_ids          [NumCores];
  int unsigned                    bound_mem          [NumCores];
  int unsigned                    bound_max;
  int unsigned                    bound_checked;
  int unsigned                    bound_dropped;
  int unsigned                    mem_wait;
  int unsigned                    mem_wait_ids;
  int unsigned                    mem_wait_max;
  bus_req_t                       mem_last_req;
  int unsigned                    starve             [  NumReq];

  // Held-request bound of the solo agent
  logic                           solo_run;
  bus_req_t                       solo_req;
  longint unsigned                solo_start;
  int unsigned                    solo_mem;
  int unsigned                    solo_stalls;
  int unsigned                    solo_grants;
  int unsigned                    solo_overtaken;
  int unsigned                    solo_max;
  logic            [  NumReq-1:0] aged_prev;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Take the netlist of the fabric, which has no parameters, under TSD_NETLIST
  tsd_bus_fabric
`ifndef TSD_NETLIST
  #(
    .NumCores(NumCores)
  )
`endif
  u_dut (
    .clk_i               (clk),
    .rst_ni              (rst_n),
    .l1_bus_req_i        (l1_bus_req),
    .bus_l1_grant_o      (bus_l1_grant),
    .l1_bus_sresp_i      (l1_bus_sresp),
    .l1_bus_beat_i       (l1_bus_beat),
    .bus_l1_beat_ready_o (bus_l1_beat_ready),
    .mem_bus_req_i       (mem_bus_req),
    .mem_bus_next_i      (mem_bus_next),
    .bus_mem_grant_o     (bus_mem_grant),
    .mem_bus_sresp_i     (mem_bus_sresp),
    .mem_bus_beat_i      (mem_bus_beat),
    .bus_mem_beat_ready_o(bus_mem_beat_ready),
    .mem_bus_cmpl_i      (mem_bus_cmpl),
    .bus_snoop_o         (bus_snoop),
    .bus_commit_o        (bus_commit),
    .bus_beat_o          (bus_beat),
    .bus_cmpl_o          (bus_cmpl)
  );

  // Count memory-side grants made while an L1 request to the same line was beside them in A2,
  // and those among them that came right after another memory-side grant
  bus_req_t    [NumReq-1:0] req_d1;
  bus_req_t    [NumReq-1:0] req_d2;
  logic                     mem_grant_d1;
  int unsigned              collide_grants;
  int unsigned              collide_adjacent;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_d1       <= '0;
      req_d2       <= '0;
      mem_grant_d1 <= 1'b0;
    end else begin
      if (bus_mem_grant) begin
        for (int unsigned a = 0; a < NumCores; a++) begin
          if (req_d2[a].valid && req_d2[a].line == bus_snoop.line) begin
            collide_grants++;
            if (mem_grant_d1) collide_adjacent++;
            break;
          end
        end
      end
      req_d1       <= agent_req;
      req_d2       <= req_d1;
      mem_grant_d1 <= bus_mem_grant;
    end
  end

  // Observe arbiter state for the fairness phase, which is not run on a netlist
  logic              ids_next_valid;
  logic [NumReq-1:0] arbiter_aged;
`ifdef TSD_NETLIST
  assign ids_next_valid = 1'b1;
  assign arbiter_aged   = '0;
`else
  assign ids_next_valid = u_dut.u_ids.next_valid_q;
  assign arbiter_aged   = u_dut.u_arbiter.aged_q;
`endif

  // Connect the agents, with junk on agents 0 and 1 while the fabric is in reset
  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      l1_bus_req[a]   = agent_req[a];
      l1_bus_beat[a]  = agent_beat[a];
      l1_bus_sresp[a] = agent_sresp[a];
    end
    mem_bus_req   = agent_req[MemIdx];
    mem_bus_next  = agent_next[MemIdx];
    mem_bus_beat  = agent_beat[MemIdx];
    mem_bus_sresp = agent_sresp[MemIdx];
    mem_bus_cmpl  = cmpl_drive;
    if (junk) begin
      mem_bus_cmpl   = '{valid: 1'b1, dst: 4'd2, src_tag: 4'd9, err: 1'b0};
      l1_bus_req[0]  = '{valid: 1'b1, cmd: CMD_READ_UNIQUE, line: 34'h1234, src_tag: 4'd3,
                         victim_valid: 1'b1, victim_line: 34'h4321};
      l1_bus_beat[1] = '{valid: 1'b1, tid: 6'd5, beat: 1'b0, err: 1'b0, poison: '0, data: '1};
    end
  end

  assign agent_grant = {bus_mem_grant, bus_l1_grant};
  assign agent_ready = {bus_mem_beat_ready, bus_l1_beat_ready};

  for (genvar a = 0; a < NumReq; a++) begin : gen_agent
    tb_fabric_agent #(
      .Index   (a),
      .NumCores(NumCores)
    ) u_agent (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .knobs_i        (knobs),
      .preload_i      (preload),
      .req_o          (agent_req[a]),
      .next_o         (agent_next[a]),
      .snoop_i        (bus_snoop),
      .commit_i       (bus_commit),
      .beat_bcast_i   (bus_beat),
      .beat_o         (agent_beat[a]),
      .beat_ready_i   (agent_ready[a]),
      .supply_push_i  (supply_push[a]),
      .supply_tid_i   (supply_tid),
      .selfkill_o     (agent_selfkill[a]),
      .busy_o         (agent_busy[a]),
      .errors_o       (agent_errors[a]),
      .grants_o       (agent_grants[a]),
      .kills_o        (agent_kills[a]),
      .beat_wait_max_o(agent_beat_wait[a])
    );
  end

  function automatic int unsigned index_of(input logic [AgentW-1:0] agent);
    return (agent == AgentW'(MemAgent)) ? MemIdx : int'(agent);
  endfunction

  function automatic logic moves_data(input bus_cmd_e cmd, input logic owner);
    case (cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_WRITE_BACK: return 1'b1;
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE: return owner;
      default: return 1'b0;
    endcase
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic int unsigned agent_error_sum();
    int unsigned sum;
    sum = 0;
    for (int unsigned a = 0; a < NumReq; a++) begin
      sum += agent_errors[a];
    end
    return sum;
  endfunction

  // Draw every agent's snoop answer for a new broadcast
  function automatic decision_t decide(input bus_snoop_t snoop);
    decision_t d;
    d.valid       = 1'b1;
    d.snoop       = snoop;
    d.src         = index_of(snoop.src);
    d.kill        = '0;
    d.shared      = '0;
    d.owner       = '0;
    d.snarf       = '0;
    d.owner_agent = -1;
    d.order_kill  = 1'b0;
    d.granted     = granted_request(snoop);
    if (stim_range(StreamBench, 0, 999) < kill_rate) begin
      if (!(knobs.solo && d.src == knobs.solo_agent)) begin
        d.kill[stim_range(StreamBench, 0, NumReq-1)] = 1'b1;
      end
    end
    // Kill every broadcast to a line while the requester of a data transaction on it waits
    // for its completion, its own later requests included, as an ordered MSHR or WriteBack does
    foreach (held_q[h]) begin
      if (held_q[h].line == snoop.line) begin
        d.kill[index_of(held_q[h].src)] = 1'b1;
      end
    end
    for (int unsigned a = 0; a < NumCores; a++) begin
      d.shared[a] = (stim_range(StreamBench, 0, 999) < shared_rate);
    end
    if (snarf_rate > 0) begin
      for (int unsigned a = 0; a < NumCores; a++) begin
        d.snarf[a] = (stim_range(StreamBench, 0, 999) < snarf_rate);
      end
    end
    if (snoop.cmd == CMD_WRITE_BACK) begin
      // The writer holds the line, and its owner bit must not count
      d.owner[d.src] = 1'b1;
    end else if (stim_range(StreamBench, 0, 999) < owner_rate) begin
      d.owner_agent = stim_range(StreamBench, 0, NumCores - 1);
      if (d.owner_agent == int'(d.src)) begin
        d.owner_agent  = -1;
        d.owner[d.src] = (stim_range(StreamBench, 0, 1) == 1);
      end else begin
        d.owner[d.owner_agent] = 1'b1;
      end
    end
    return d;
  endfunction

  // The request a broadcast granted: the latest one its agent showed with the same entry, line
  // and command. An entry keeps its notice until it is reused, which takes longer than the
  // history, so an earlier showing of the same request carries the same notice.
  function automatic bus_req_t granted_request(input bus_snoop_t snoop);
    int unsigned a;
    a = index_of(snoop.src);
    for (int k = int'(req_hist[a].size()) - 1; k >= 0; k--) begin
      bus_req_t r;
      r = req_hist[a][k];
      if (r.valid && r.src_tag == snoop.src_tag && r.line == snoop.line && r.cmd == snoop.cmd) begin
        return r;
      end
    end
    errors++;
    $error("cycle %0d: broadcast of tid %0d from agent %0d names no request shown in the last %0d cycles",
           cycle, snoop.tid, a, ReqHistory);
    return '0;
  endfunction

  // Line order: a request to a line on which another L1 holds an older record, or any record
  // while its own L1 holds none there, is killed
  function automatic logic order_kills_entry(input bus_snoop_t snoop);
    int unsigned c;
    logic        own_hit;
    c = index_of(snoop.src);
    if (c >= NumCores || snoop.cmd == CMD_WRITE_BACK || snoop.cmd == CMD_BACK_INVALIDATE) begin
      return 1'b0;
    end
    own_hit = order_rec[c].valid && order_rec[c].line == snoop.line;
    for (int unsigned a = 0; a < NumCores; a++) begin
      if (a == c || !order_rec[a].valid || order_rec[a].line != snoop.line) continue;
      if (!(own_hit && order_rec[c].age < order_rec[a].age)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Step the records by the broadcast and the commit of this cycle
  function automatic void order_step();
    logic [NumCores-1:0] drop;
    logic [NumCores-1:0] create;
    logic [NumCores-1:0] own_broadcast;
    drop          = '0;
    create        = '0;
    own_broadcast = '0;

    // Drop a record when its tag asks for another line, or another entry of its L1 is
    // broadcast twice since the recorded one
    if (bus_snoop.valid && index_of(bus_snoop.src) < NumCores) begin
      int unsigned a;
      a = index_of(bus_snoop.src);
      own_broadcast[a] = 1'b1;
      if (order_rec[a].valid) begin
        if (bus_snoop.src_tag == order_rec[a].src_tag) begin
          if (bus_snoop.line != order_rec[a].line) drop[a] = 1'b1;
        end else if (order_rec[a].seen[bus_snoop.src_tag]) begin
          drop[a] = 1'b1;
        end
      end
    end

    // End a record at an unkilled request of its L1 on its line, or at a snarf, and make one
    // at a kill for the line
    if (order_commit_seen && index_of(bus_commit.src) < NumCores
        && bus_commit.cmd != CMD_WRITE_BACK && bus_commit.cmd != CMD_BACK_INVALIDATE) begin
      int unsigned s;
      s = index_of(bus_commit.src);
      if (bus_commit.killed && order_commit_conflict && !order_rec[s].valid) begin
        create[s] = 1'b1;
      end
      if (!bus_commit.killed && order_rec[s].valid && order_rec[s].line == bus_commit.line) begin
        drop[s] = 1'b1;
      end
    end
    if (order_commit_seen && !bus_commit.killed && bus_commit.cmd == CMD_READ_SHARED) begin
      for (int unsigned a = 0; a < NumCores; a++) begin
        if (a != index_of(bus_commit.src) && order_rec[a].valid && order_rec[a].read_shared
            && order_rec[a].line == bus_commit.line && order_commit_shared[a]) begin
          drop[a] = 1'b1;
        end
      end
    end

    // Drop a record whose L1 has not been broadcast for the idle limit
    for (int unsigned a = 0; a < NumCores; a++) begin
      if (order_rec[a].valid && order_rec[a].idle == OrderIdleLimit) drop[a] = 1'b1;
    end

    for (int unsigned a = 0; a < NumCores; a++) begin
      if (create[a]) begin
        order_rec[a] = '{valid: 1'b1, line: bus_commit.line, src_tag: bus_commit.src_tag,
                         read_shared: bus_commit.cmd == CMD_READ_SHARED, age: order_age,
                         idle: 0, seen: '0};
        order_age++;
        order_records++;
      end else if (!order_rec[a].valid) begin
        continue;
      end else if (drop[a]) begin
        order_rec[a].valid = 1'b0;
      end else if (own_broadcast[a]) begin
        order_rec[a].idle = 0;
        if (bus_snoop.src_tag == order_rec[a].src_tag) order_rec[a].seen = '0;
        else order_rec[a].seen[bus_snoop.src_tag] = 1'b1;
      end else begin
        order_rec[a].idle++;
      end
    end
    order_commit_seen = 1'b0;
  endfunction

  // Check one commit against its broadcast and the answers given
  task automatic check_commit(input decision_t d);
    bus_snoop_t head;
    logic       want_killed;
    logic       want_shared;
    logic       want_owner;
    int         supplier;
    commits++;
    if (order_q.size() == 0) begin
      fail($sformatf("commit of tid %0d without a broadcast", bus_commit.tid));
      return;
    end
    head = order_q.pop_front();
    if (bus_commit.tid != head.tid || bus_commit.line != head.line || bus_commit.src != head.src
        || bus_commit.cmd != head.cmd || bus_commit.src_tag != head.src_tag) begin
      fail($sformatf(
           "commit tid %0d line %h out of broadcast order, expected tid %0d line %h",
           bus_commit.tid,
           bus_commit.line,
           head.tid,
           head.line
           ));
    end
    if (!d.valid || d.snoop.tid != bus_commit.tid) begin
      fail($sformatf("commit of tid %0d not four cycles after its broadcast", bus_commit.tid));
      return;
    end
    want_killed = (|d.kill) | d.order_kill;
    order_commit_seen     = 1'b1;
    order_commit_conflict = d.order_kill;
    order_commit_shared   = d.shared;
    for (int unsigned a = 0; a < NumCores; a++) begin
      if (a != d.src) order_commit_conflict |= d.kill[a];
    end
    if (d.order_kill) order_kills++;
    want_shared = 1'b0;
    want_owner  = 1'b0;
    for (int unsigned a = 0; a < NumReq; a++) begin
      if (a != d.src) begin
        want_shared |= d.shared[a];
        want_owner |= d.owner[a];
      end else if (d.snoop.cmd == CMD_CLEAN_SHARED || d.snoop.cmd == CMD_CLEAN_INVALID) begin
        want_owner |= d.owner[a];
      end
    end
    if (bus_commit.killed != want_killed || bus_commit.shared != want_shared
        || bus_commit.owner != want_owner) begin
      fail($sformatf(
           "commit of tid %0d: killed %b shared %b owner %b, expected %b %b %b",
           bus_commit.tid,
           bus_commit.killed,
           bus_commit.shared,
           bus_commit.owner,
           want_killed,
           want_shared,
           want_owner
           ));
    end

    // The notice and the snarf answers pass through unchanged, killed or not
    check_commit_fields(d);

    // Free the ID or hand the line to its source
    if (!id_busy[bus_commit.tid] || id_data[bus_commit.tid]) begin
      fail($sformatf("commit of tid %0d that is not in the window", bus_commit.tid));
    end
    if (want_killed) begin
      kills++;
      free_id(bus_commit.tid);
      if (d.src < NumCores && !bound_run[d.src]) begin
        bound_run[d.src]   = 1'b1;
        bound_start[d.src] = cycle;
        bound_ids[d.src]   = 0;
        bound_mem[d.src]   = 0;
      end
    end else if (!moves_data(bus_commit.cmd, want_owner)) begin
      free_id(bus_commit.tid);
    end else begin
      id_data[bus_commit.tid] = 1'b1;
      id_second[bus_commit.tid] = 1'b0;
      id_info[bus_commit.tid] = '{
        src: bus_commit.src,
        src_tag: bus_commit.src_tag,
        needs_cmpl: !(bus_commit.cmd == CMD_READ_SHARED || bus_commit.cmd == CMD_READ_UNIQUE)
      };
      held_q.push_back('{line: bus_commit.line, src: bus_commit.src, src_tag: bus_commit.src_tag,
                         tid: bus_commit.tid, needs_cmpl: id_info[bus_commit.tid].needs_cmpl});
      if (bus_commit.cmd == CMD_WRITE_BACK) begin
        supplier = d.src;
      end else if (d.owner_agent >= 0) begin
        supplier = d.owner_agent;
      end else if (d.owner[d.src]) begin
        supplier = d.src;
      end else begin
        supplier = MemIdx;
      end
      supply_push[supplier] <= 1'b1;
      supply_tid            <= bus_commit.tid;
    end
  endtask

  // Victim fields of the granted request, and the snarf answer of every L1 but the requester
  task automatic check_commit_fields(input decision_t d);
    logic [MaxCores-1:0] want_snarf;
    want_snarf = '0;
    for (int unsigned a = 0; a < NumCores; a++) begin
      if (a != d.src) want_snarf[a] = d.snarf[a];
    end
    if (bus_commit.victim_valid != d.granted.victim_valid
        || (d.granted.victim_valid && bus_commit.victim_line != d.granted.victim_line)) begin
      fail($sformatf(
           "commit of tid %0d (killed %b) carries notice %b line %h, its request %b line %h",
           bus_commit.tid,
           bus_commit.killed,
           bus_commit.victim_valid,
           bus_commit.victim_line,
           d.granted.victim_valid,
           d.granted.victim_line
           ));
    end
    if (bus_commit.snarf != want_snarf) begin
      fail($sformatf(
           "commit of tid %0d (killed %b) from agent %0d carries snarf %b, the L1s answered %b",
           bus_commit.tid,
           bus_commit.killed,
           d.src,
           bus_commit.snarf,
           d.snarf[NumCores-1:0]
           ));
    end
    if (bus_commit.victim_valid && bus_commit.killed) notice_kills++;
    if (bus_commit.victim_valid && !bus_commit.killed) notice_commits++;
    if (want_snarf != '0) snarf_commits++;
    if (d.src < NumCores && d.snarf[d.src]) snarf_own_masked++;
  endtask

  // End a data transaction at its last beat, or at its acknowledgment if it needs one
  function automatic void release_held_tid(input logic [TxnIdW-1:0] tid);
    foreach (held_q[h]) begin
      if (held_q[h].tid == tid && !held_q[h].needs_cmpl) begin
        held_q.delete(h);
        return;
      end
    end
  endfunction

  function automatic void release_held_cmpl(input bus_cmpl_t cmpl);
    foreach (held_q[h]) begin
      if (held_q[h].needs_cmpl && held_q[h].src == cmpl.dst && held_q[h].src_tag == cmpl.src_tag)
      begin
        held_q.delete(h);
        return;
      end
    end
  endfunction

  task automatic free_id(input logic [TxnIdW-1:0] tid);
    if (!id_busy[tid]) begin
      fail($sformatf("tid %0d freed while free", tid));
    end
    id_busy[tid] = 1'b0;
    id_data[tid] = 1'b0;
    busy_count--;
    frees++;
  endtask

  // Check a broadcast for the window rule, the ID pool and the grant bounds
  task automatic check_broadcast();
    int unsigned src;
    broadcasts++;
    src = index_of(bus_snoop.src);
    if (!agent_grant[src] || $countones(agent_grant) != 1) begin
      fail($sformatf("broadcast from agent %0d with grants %b", src, agent_grant));
    end
    foreach (recent_q[k]) begin
      if (recent_q[k].valid && recent_q[k].line == bus_snoop.line) begin
        fail($sformatf("line %h broadcast twice within the snoop window", bus_snoop.line));
      end
    end
    if (id_busy[bus_snoop.tid]) begin
      fail($sformatf("tid %0d granted while busy", bus_snoop.tid));
    end else begin
      busy_count++;
    end
    id_busy[bus_snoop.tid] = 1'b1;
    id_data[bus_snoop.tid] = 1'b0;
    if (busy_count > busy_peak) begin
      busy_peak = busy_count;
    end
    order_q.push_back(bus_snoop);

    if (src < NumCores && bound_run[src]) begin
      int unsigned limit;
      limit = GrantBound + WinnerCost * bound_mem[src] + bound_ids[src];
      if (cycle - bound_start[src] > longint'(bound_max)) begin
        bound_max = int'(cycle - bound_start[src]);
      end
      if (cycle - bound_start[src] > longint'(limit)) begin
        fail($sformatf(
             "agent %0d granted %0d cycles after its kill, bound %0d",
             src,
             cycle - bound_start[src],
             limit
             ));
      end
      bound_checked++;
      bound_run[src] = 1'b0;
    end
    if (src == MemIdx) begin
      for (int unsigned a = 0; a < NumCores; a++) begin
        bound_mem[a]++;
      end
      if (bus_snoop.cmd == CMD_BACK_INVALIDATE && mem_wait > BackInvalBound + mem_wait_ids) begin
        fail($sformatf(
             "BackInvalidate granted after %0d cycles (%0d IDs busy)", mem_wait, busy_count));
      end
      if (mem_wait > mem_wait_max) begin
        mem_wait_max = mem_wait;
      end
    end
  endtask

  task automatic clear_scoreboard();
    foreach (order_rec[a]) order_rec[a].valid = 1'b0;
    order_commit_seen = 1'b0;
    for (int unsigned k = 0; k < 2; k++) begin
      early_q[k].valid = 1'b0;
      late_q[k].valid  = 1'b0;
    end
    recent_q     = {};
    order_q      = {};
    for (int unsigned a = 0; a < NumReq; a++) req_hist[a] = {};
    cmpl_q       = {};
    held_q       = {};
    busy_count   = 0;
    full_history = 0;
    expect_beat  = '0;
    cmpl_prev    = '0;
    mem_wait     = 0;
    mem_wait_ids = 0;
    mem_last_req = '0;
    for (int unsigned t = 0; t < TxnIds; t++) begin
      id_busy[t] = 1'b0;
      id_data[t] = 1'b0;
    end
    for (int unsigned a = 0; a < NumCores; a++) begin
      bound_run[a] = 1'b0;
    end
    for (int unsigned a = 0; a < NumReq; a++) begin
      starve[a] = 0;
    end
    solo_run = 1'b0;
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    busy_peak     = 0;
    broadcasts    = 0;
    commits       = 0;
    kills         = 0;
    order_kills   = 0;
    order_records = 0;
    frees         = 0;
    beat_cycles   = 0;
    bound_max     = 0;
    bound_checked = 0;
    bound_dropped = 0;
    mem_wait_max  = 0;
    solo_run      = 1'b0;
    aged_prev     = '0;
    snarf_rate    = 0;
    clear_scoreboard();
  end

  // Scoreboard and snoop responders
  always @(posedge clk) begin
    supply_push <= '0;
    if (!rst_n) begin
      if (|agent_grant || |agent_ready || bus_cmpl.valid || bus_snoop.valid || bus_commit.valid
          || bus_beat.valid) begin
        fail("fabric grants, accepts or broadcasts while in reset");
      end
      clear_scoreboard();
      agent_sresp <= '0;
      cmpl_drive  <= '0;
    end else begin
      decision_t commit_decision;
      decision_t made;
      cycle++;
      full_history = {full_history[IdLag-1:0], busy_count + 2 >= TxnIds};

      // Taken beats reappear on the broadcast one cycle later
      if (expect_beat.valid != bus_beat.valid
          || (expect_beat.valid && expect_beat != bus_beat)) begin
        fail($sformatf(
             "beat broadcast %b tid %0d differs from the beat taken (%b tid %0d)",
             bus_beat.valid,
             bus_beat.tid,
             expect_beat.valid,
             expect_beat.tid
             ));
      end
      expect_beat = '0;
      if ($countones(agent_ready & {mem_bus_beat.valid, l1_valid_beats()}) > 1) begin
        fail("two beats taken in one cycle");
      end
      for (int unsigned a = 0; a < NumReq; a++) begin
        if (agent_ready[a] && agent_beat[a].valid) begin
          expect_beat = agent_beat[a];
        end
      end
      if (bus_beat.valid) begin
        beat_cycles++;
        if (!id_busy[bus_beat.tid] || !id_data[bus_beat.tid]) begin
          fail($sformatf("beat for tid %0d that has no committed data", bus_beat.tid));
        end else if (bus_beat.beat != id_second[bus_beat.tid]) begin
          fail($sformatf("beat %0d of tid %0d out of order", bus_beat.beat, bus_beat.tid));
        end else if (bus_beat.beat) begin
          release_held_tid(bus_beat.tid);
          if (id_info[bus_beat.tid].needs_cmpl) begin
            cmpl_q.push_back('{valid: 1'b1, dst: id_info[bus_beat.tid].src,
                             src_tag: id_info[bus_beat.tid].src_tag, err: 1'b0});
          end
          free_id(bus_beat.tid);
        end else begin
          id_second[bus_beat.tid] = 1'b1;
        end
      end

      // Commits at T+4 against the answers given at T+3
      commit_decision = late_q[1];
      if (bus_commit.valid) begin
        check_commit(commit_decision);
      end else if (commit_decision.valid) begin
        fail($sformatf(
             "no commit four cycles after the broadcast of tid %0d", commit_decision.snoop.tid));
      end

      // Keep the requests of the last cycles
      for (int unsigned a = 0; a < NumReq; a++) begin
        req_hist[a].push_back(agent_req[a]);
        if (req_hist[a].size() > ReqHistory) void'(req_hist[a].pop_front());
      end

      // Broadcasts at T
      if (bus_snoop.valid) begin
        check_broadcast();
        made = decide(bus_snoop);
      end else begin
        made = '{valid: 1'b0, default: '0};
      end
      recent_q.push_back(bus_snoop);
      if (recent_q.size() > SnoopWindow - 1) begin
        void'(recent_q.pop_front());
      end
      if (mem_bus_req.valid && !bus_mem_grant && mem_bus_req == mem_last_req) begin
        mem_wait++;
        if (full_history != 0) begin
          mem_wait_ids++;
        end
      end else begin
        mem_wait     = (mem_bus_req.valid && !bus_mem_grant) ? 1 : 0;
        mem_wait_ids = 0;
      end
      mem_last_req = mem_bus_req;

      // Answer at T+3, adding the requester's own kill, and take the line order's kill from the
      // records held at T+2
      late_q[1] = late_q[0];
      late_q[0] = early_q[1];
      if (late_q[0].valid) begin
        late_q[0].order_kill = order_kills_entry(late_q[0].snoop);
      end
      order_step();
      if (late_q[0].valid && agent_selfkill[late_q[0].src][late_q[0].snoop.tid]) begin
        late_q[0].kill[late_q[0].src] = 1'b1;
      end
      for (int unsigned a = 0; a < NumReq; a++) begin
        agent_sresp[a] <= '{
          valid: late_q[0].valid,
          tid: late_q[0].valid ? late_q[0].snoop.tid : '0,
          shared: late_q[0].shared[a],
          owner: late_q[0].owner[a],
          kill: late_q[0].kill[a],
          snarf: late_q[0].snarf[a]
        };
      end
      early_q[1] = early_q[0];
      early_q[0] = made;

      // Every waiting request is granted in the end
      for (int unsigned a = 0; a < NumReq; a++) begin
        if (agent_req[a].valid && !agent_grant[a] && !knobs.hold_beats) begin
          starve[a]++;
        end else begin
          starve[a] = 0;
        end
        if (starve[a] > StarveLimit) begin
          fail($sformatf("agent %0d requested for %0d cycles without a grant", a, StarveLimit));
          starve[a] = 0;
        end
      end

      // Follow the solo agent's held request to its grant
      if (knobs.solo) begin
        int unsigned s;
        s = knobs.solo_agent;
        if (agent_grant[s]) begin
          if (solo_run) begin
            int unsigned limit;
            limit = held_wait(NumCores, solo_mem, solo_stalls);
            if (cycle - solo_start > longint'(solo_max)) begin
              solo_max = int'(cycle - solo_start);
            end
            if (cycle - solo_start > longint'(limit)) begin
              fail($sformatf(
                   "agent %0d granted %0d cycles after its request, held bound %0d",
                   s,
                   cycle - solo_start,
                   limit
                   ));
            end
            solo_grants++;
          end
          solo_run = 1'b0;
        end else if (agent_req[s].valid && (!solo_run || agent_req[s] != solo_req)) begin
          solo_run    = 1'b1;
          solo_req    = agent_req[s];
          solo_start  = cycle;
          solo_mem    = 0;
          solo_stalls = 0;
        end else if (!agent_req[s].valid) begin
          solo_run = 1'b0;
        end else begin
          solo_mem += bus_mem_grant;
          solo_stalls += !ids_next_valid;
          for (int unsigned o = 0; o < NumReq; o++) begin
            if (o != s && agent_grant[o] && aged_prev[o]) begin
              solo_overtaken++;
            end
          end
        end
      end
      aged_prev = arbiter_aged;

      // Grant bound bookkeeping
      for (int unsigned a = 0; a < NumCores; a++) begin
        if (bound_run[a]) begin
          if (full_history != 0) begin
            bound_ids[a]++;
          end
          if (cycle > bound_start[a] && !agent_req[a].valid) begin
            bound_run[a] = 1'b0;
            bound_dropped++;
          end
        end
      end

      // Forwarded acknowledgments
      if (bus_cmpl != cmpl_prev && (bus_cmpl.valid || cmpl_prev.valid)) begin
        fail("acknowledgment not forwarded one cycle later");
      end
      cmpl_prev = mem_bus_cmpl;
      if (cmpl_q.size() > 0 && stim_range(StreamBench, 0, 1) == 1) begin
        release_held_cmpl(cmpl_q[0]);
        cmpl_drive <= cmpl_q.pop_front();
      end else begin
        cmpl_drive <= '0;
      end
    end
  end

  function automatic logic [NumCores-1:0] l1_valid_beats();
    logic [NumCores-1:0] valid;
    for (int unsigned a = 0; a < NumCores; a++) begin
      valid[a] = l1_bus_beat[a].valid;
    end
    return valid;
  endfunction

  // Phase control
  int unsigned passed;
  int unsigned failed;

  function automatic tb_knobs_t base_knobs();
    tb_knobs_t k;
    k.generate_new    = 1'b1;
    k.hold_beats      = 1'b0;
    k.line_mode       = LINES_POOL;
    k.cmd_mix         = MIX_ALL;
    k.line_base       = 32'h100;
    k.pool_lines      = 16;
    k.new_rate        = 150;
    k.change_rate     = 5;
    k.back_inval_rate = 20;
    k.notice_rate     = 0;
    k.mem_entries     = 4;
    k.beat_delay_max  = 3;
    k.solo            = 1'b0;
    k.solo_agent      = 0;
    k.solo_line_base  = 0;
    return k;
  endfunction

  task automatic drain(input string name);
    int unsigned waited;
    @(negedge clk);
    knobs.generate_new = 1'b0;
    knobs.hold_beats = 1'b0;
    waited = 0;
    while ((|agent_busy || busy_count != 0 || order_q.size() != 0 || cmpl_q.size() != 0)
           && waited < DrainLimit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= DrainLimit) begin
      fail($sformatf(
           "%s: traffic did not drain (%0d IDs busy, agents busy %b)", name, busy_count, agent_busy
           ));
    end
    repeat (8) @(negedge clk);
  endtask

  // Clear the figures reported for one phase
  task automatic start_phase();
    broadcasts    = 0;
    kills         = 0;
    order_kills   = 0;
    order_records = 0;
    busy_peak     = 0;
    bound_max     = 0;
    bound_checked = 0;
    bound_dropped = 0;
    mem_wait_max  = 0;
  endtask

  task automatic finish_phase(input string name, input int unsigned errors_before);
    int unsigned found;
    found = errors + agent_error_sum() - errors_before;
    $display("phase %s: %0d broadcasts, %0d kills, at most %0d IDs busy", name, broadcasts, kills,
             busy_peak);
    $display("phase %s: %0d requests recorded by the line order, %0d kills by it", name,
             order_records, order_kills);
    $display("phase %s: %0d grants after a kill, the longest %0d cycles (bound %0d plus stalls)",
             name, bound_checked, bound_max, GrantBound);
    if (found == 0) begin
      passed++;
      $display("phase %s: passed", name);
    end else begin
      failed++;
      $display("phase %s: FAILED with %0d errors", name, found);
    end
  endtask

  task automatic run_traffic(input string name, input int unsigned cycles);
    int unsigned errors_before;
    errors_before = errors + agent_error_sum();
    start_phase();
    $display("phase %s: %0d cycles of traffic", name, cycles);
    repeat (cycles) @(negedge clk);
    drain(name);
    finish_phase(name, errors_before);
  endtask

  task automatic phase_random();
    @(negedge clk);
    knobs       = base_knobs();
    kill_rate   = 150;
    owner_rate  = 300;
    shared_rate = 200;
    run_traffic("random", 20000);
  endtask

  // Misses with clean-eviction notices and L1s that snarf, with many kills, so that killed and
  // committed transactions both carry them
  task automatic phase_notice();
    int unsigned errors_before;
    @(negedge clk);
    errors_before      = errors + agent_error_sum();
    knobs              = base_knobs();
    knobs.cmd_mix      = MIX_READS;
    knobs.notice_rate  = 500;
    kill_rate          = 300;
    owner_rate         = 200;
    shared_rate        = 200;
    snarf_rate         = 300;
    notice_commits     = 0;
    notice_kills       = 0;
    snarf_commits      = 0;
    snarf_own_masked   = 0;
    start_phase();
    $display("phase notice: 20000 cycles of misses with notices and snarf answers");
    repeat (20000) @(negedge clk);
    drain("notice");
    $display("phase notice: %0d notices committed, %0d killed, %0d commits with a snarf bit, %0d requester snarf answers left out",
             notice_commits, notice_kills, snarf_commits, snarf_own_masked);
    if (notice_commits == 0 || notice_kills == 0) begin
      fail("notice: no notice was carried by both a committed and a killed transaction");
    end
    if (snarf_commits == 0 || snarf_own_masked == 0) begin
      fail("notice: no snarf answer reached a commit, or none of a requester was left out");
    end
    snarf_rate = 0;
    finish_phase("notice", errors_before);
  endtask

  task automatic phase_aging();
    @(negedge clk);
    knobs             = base_knobs();
    knobs.pool_lines  = 2;
    knobs.line_base   = 32'h200;
    knobs.new_rate    = 400;
    knobs.change_rate = 0;
    kill_rate         = 500;
    owner_rate        = 200;
    shared_rate       = 200;
    run_traffic("aging", 20000);
    $display("phase aging: %0d waits ended by a dropped request, BackInvalidate waited at most %0d",
             bound_dropped, mem_wait_max);
  endtask

  // The memory side alone with a full queue of BackInvalidates on lines of their own, its
  // grants in adjacent cycles counted against the rate the arbiter allows
  task automatic phase_mem_queue();
    int unsigned errors_before;
    int unsigned cycles;
    int unsigned grants;
    int unsigned adjacent;
    int unsigned full_cycles;
    int unsigned run;
    int unsigned longest_run;
    real         rate;
    @(negedge clk);
    errors_before         = errors + agent_error_sum();
    knobs                 = base_knobs();
    knobs.line_mode       = LINES_UNIQUE;
    knobs.new_rate        = 0;
    knobs.change_rate     = 0;
    knobs.back_inval_rate = 1000;
    knobs.mem_entries     = Entries;
    kill_rate             = 0;
    owner_rate            = 0;
    shared_rate           = 0;
    start_phase();
    $display("phase mem_queue: memory side alone, up to %0d BackInvalidates pending",
             Entries);

    // Let the queue fill, then count
    repeat (50) @(negedge clk);
    cycles      = 4000;
    grants      = 0;
    adjacent    = 0;
    full_cycles = 0;
    run         = 0;
    longest_run = 0;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (mem_bus_req.valid && mem_bus_next.valid) full_cycles++;
      if (bus_mem_grant) begin
        grants++;
        run++;
        if (run > 1) adjacent++;
        if (run > longest_run) longest_run = run;
      end else begin
        run = 0;
      end
    end
    rate = real'(grants) / real'(cycles);
    $display("phase mem_queue: %0d memory-side grants in %0d cycles (%0.3f a cycle), %0d right after another",
             grants, cycles, rate, adjacent);
    $display("phase mem_queue: queue full in %0d cycles, longest run %0d, allowed %0d in any %0d cycles",
             full_cycles, longest_run, MemGrantRun, MemGrantSpan);

    // Expect the derived rate, from below, with the queue full throughout
    if (adjacent == 0) begin
      fail("no two memory-side grants in adjacent cycles");
    end
    if (longest_run > MemGrantRun) begin
      fail($sformatf("%0d memory-side grants in a row", longest_run));
    end
    if (full_cycles < cycles * 3 / 4) begin
      fail($sformatf("memory-side queue full in only %0d of %0d cycles", full_cycles, cycles));
    end
    if (grants * MemGrantSpan > cycles * MemGrantRun + MemGrantRun) begin
      fail($sformatf("%0d memory-side grants in %0d cycles is above the rate allowed", grants,
                     cycles));
    end
    if (grants * MemGrantSpan < full_cycles * MemGrantRun - MemGrantSpan * 10) begin
      fail($sformatf("%0d memory-side grants in %0d cycles with the queue full, below %0d in %0d",
                     grants, full_cycles, MemGrantRun, MemGrantSpan));
    end
    @(negedge clk);
    drain("mem_queue");
    finish_phase("mem_queue", errors_before);
  endtask

  // BackInvalidates from a full queue and L1 requests on the same four lines, so that the
  // memory side wins in A2 beside an L1 request to its line, also as the second of two grants
  task automatic phase_mem_collide();
    int unsigned errors_before;
    @(negedge clk);
    errors_before         = errors + agent_error_sum();
    knobs                 = base_knobs();
    knobs.pool_lines      = 4;
    knobs.line_base       = 32'h400;
    knobs.new_rate        = 100;
    knobs.change_rate     = 0;
    knobs.back_inval_rate = 700;
    knobs.mem_entries     = Entries;
    kill_rate             = 100;
    owner_rate            = 200;
    shared_rate           = 200;
    collide_grants        = 0;
    collide_adjacent      = 0;
    start_phase();
    $display("phase mem_collide: 20000 cycles, BackInvalidates and L1 requests on 4 lines, then a reset");
    repeat (20000) @(negedge clk);

    // Reset while the memory side's queue is full and its head was just granted
    while (!(bus_mem_grant && mem_bus_next.valid)) @(negedge clk);
    $display("phase mem_collide: reset with two memory-side requests queued, one granted");
    reset_in_traffic("mem_collide");
    repeat (1500) @(negedge clk);
    drain("mem_collide");
    $display("phase mem_collide: %0d memory-side grants beside an L1 request to their line, %0d of them right after another memory-side grant",
             collide_grants, collide_adjacent);
    if (collide_grants == 0 || collide_adjacent == 0) begin
      fail("no memory-side grant beside an L1 request to its line, alone and right after another");
    end
    finish_phase("mem_collide", errors_before);
  endtask

  // One agent on lines of its own while the others contend for a few lines and are killed often
  task automatic phase_fairness();
    int unsigned errors_before;
    @(negedge clk);
    errors_before         = errors + agent_error_sum();
    knobs                 = base_knobs();
    knobs.solo            = 1'b1;
    knobs.solo_agent      = 3;
    knobs.solo_line_base  = 32'h30_0000;
    knobs.pool_lines      = 12;
    knobs.line_base       = 32'h300;
    knobs.new_rate        = 600;
    knobs.change_rate     = 0;
    knobs.back_inval_rate = 0;
    kill_rate             = 600;
    owner_rate            = 200;
    shared_rate           = 200;
    solo_run              = 1'b0;
    solo_grants           = 0;
    solo_overtaken        = 0;
    solo_max              = 0;
    start_phase();
    $display("phase fairness: agent %0d on its own lines, the others on %0d lines with kills",
             knobs.solo_agent, knobs.pool_lines);
    repeat (20000) @(negedge clk);
    drain("fairness");
    $display(
      "phase fairness: agent %0d granted %0d times, passed over by aged requesters %0d times",
      knobs.solo_agent, solo_grants, solo_overtaken);
    $display("phase fairness: longest held wait %0d cycles (bound %0d plus stalls)", solo_max,
             held_wait(NumCores, 0, 0));
    if (solo_grants == 0 || solo_overtaken == 0) begin
      fail("fairness: the solo agent was never passed over by an aged requester");
    end
    knobs.solo = 1'b0;
    finish_phase("fairness", errors_before);
  endtask

  task automatic phase_exhaust();
    int unsigned errors_before;
    int unsigned waited;
    int unsigned granted;
    errors_before = errors + agent_error_sum();
    start_phase();
    @(negedge clk);
    knobs                 = base_knobs();
    knobs.line_mode       = LINES_UNIQUE;
    knobs.line_base       = 32'h10_0000;
    knobs.cmd_mix         = MIX_DATA_ONLY;
    knobs.hold_beats      = 1'b1;
    knobs.new_rate        = 500;
    knobs.change_rate     = 0;
    knobs.back_inval_rate = 0;
    kill_rate             = 0;
    owner_rate            = 0;
    shared_rate           = 100;
    $display("phase exhaust: holding every beat until all IDs are busy");
    waited = 0;
    while (busy_count < TxnIds && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (busy_count < TxnIds) begin
      fail($sformatf("exhaust: only %0d IDs became busy", busy_count));
    end
    granted = broadcasts;
    repeat (100) @(negedge clk);
    if (broadcasts != granted) begin
      fail("exhaust: grant without a free ID");
    end
    if (!(|{mem_bus_req.valid, l1_valid_requests()})) begin
      fail("exhaust: no request waited while the pool was empty");
    end
    $display("phase exhaust: %0d IDs busy, requests held for 100 cycles; releasing beats",
             busy_count);
    knobs.hold_beats = 1'b0;
    repeat (1000) @(negedge clk);
    drain("exhaust");
    finish_phase("exhaust", errors_before);
  endtask

  function automatic logic [NumCores-1:0] l1_valid_requests();
    logic [NumCores-1:0] valid;
    for (int unsigned a = 0; a < NumCores; a++) begin
      valid[a] = l1_bus_req[a].valid;
    end
    return valid;
  endfunction

  task automatic phase_contention();
    int unsigned before_cycles;
    int unsigned before_beats;
    int unsigned wait_max;
    @(negedge clk);
    knobs                 = base_knobs();
    knobs.line_mode       = LINES_UNIQUE;
    knobs.line_base       = 32'h20_0000;
    knobs.cmd_mix         = MIX_READS;
    knobs.new_rate        = 600;
    knobs.change_rate     = 0;
    knobs.beat_delay_max  = 0;
    knobs.back_inval_rate = 0;
    kill_rate             = 0;
    owner_rate            = 800;
    shared_rate           = 100;
    before_cycles         = int'(cycle);
    before_beats          = beat_cycles;
    run_traffic("contention", 4000);
    wait_max = 0;
    for (int unsigned a = 0; a < NumReq; a++) begin
      if (agent_beat_wait[a] > wait_max) begin
        wait_max = agent_beat_wait[a];
      end
    end
    $display("phase contention: channel busy %0d of %0d cycles, longest beat 0 wait %0d cycles",
             beat_cycles - before_beats, int'(cycle) - before_cycles, wait_max);
  endtask

  task automatic phase_reset();
    int unsigned     errors_before;
    errors_before = errors + agent_error_sum();
    start_phase();
    @(negedge clk);
    knobs       = base_knobs();
    kill_rate   = 150;
    owner_rate  = 300;
    shared_rate = 200;
    $display("phase reset: reset in the middle of traffic");
    repeat (500 + stim_range(StreamTest, 0, 50)) @(negedge clk);
    reset_in_traffic("reset");
    repeat (1500) @(negedge clk);
    drain("reset");
    finish_phase("reset", errors_before);
  endtask

  // Assert the reset between clock edges, with junk on the agent ports, and check that a
  // request presented in the first cycle after it is granted
  task automatic reset_in_traffic(input string name);
    longint unsigned release_cycle;
    int unsigned     first_grants;
    #3;
    rst_n = 1'b0;
    junk  = 1'b1;
    repeat (4) @(posedge clk);
    preload = 1'b1;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    junk    = 1'b0;
    preload = 1'b0;
    release_cycle = cycle;
    first_grants  = agent_grants[0];
    repeat (4) @(posedge clk);
    #1;
    if (agent_grants[0] == first_grants) begin
      fail("request presented in the first cycle after reset was not granted within 3 cycles");
    end
    $display("phase %s: first request after reset granted, traffic resumes at cycle %0d", name,
             release_cycle);
  endtask

  task automatic reset_all();
    rst_n   = 1'b0;
    junk    = 1'b0;
    preload = 1'b0;
    knobs   = base_knobs();
    knobs.generate_new = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  initial begin
    string phase;
    passed      = 0;
    failed      = 0;
    kill_rate   = 0;
    owner_rate  = 0;
    shared_rate = 0;
    if (!$value$plusargs("phase=%s", phase)) begin
      phase = "all";
    end
    $display("tb_fabric: %0d cores, grant bound after a kill %0d cycles, phase %s", NumCores,
             GrantBound, phase);

    // Start out of reset and fall before the first clock edge, so the asynchronous resets see
    // an edge from a random start
    rst_n = 1'b1;
    #1;
    reset_all();
    if (phase == "all" || phase == "random") phase_random();
    if (phase == "all" || phase == "aging") phase_aging();
    if (phase == "all" || phase == "exhaust") phase_exhaust();
    if (phase == "all" || phase == "contention") phase_contention();
    if (phase == "all" || phase == "reset") phase_reset();
`ifdef TSD_NETLIST
    if (phase == "fairness") begin
      $fatal(1, "tb_fabric: the fairness phase reads arbiter state that a netlist does not have");
    end
`endif
    if (phase == "fairness") phase_fairness();
    if (phase == "mem_queue") phase_mem_queue();
    if (phase == "mem_collide") phase_mem_collide();
    if (phase == "notice") phase_notice();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_fabric: %0d phases failed", failed);
    end
    $finish;
  end

  initial begin
    repeat (2_000_000) @(posedge clk);
    $fatal(1, "tb_fabric: timeout");
  end

endmodule
