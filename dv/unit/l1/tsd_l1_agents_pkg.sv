// L1 testbench state of the other agents and the memory side

package tsd_l1_agents_pkg;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;

  // Agent number of the cache under test
  logic [AgentW-1:0] agent_id;

  typedef enum int {
    DATA_NONE,
    DATA_L1,
    DATA_REMOTE,
    DATA_MEM
  } data_src_e;

  typedef enum int {
    BEAT_NONE,
    BEAT_L1,
    BEAT_MEM,
    BEAT_REMOTE
  } beat_src_e;

  // Transaction by ID
  typedef struct {
    bit         busy;
    bus_snoop_t snoop;
    longint     bcast_cycle;
    longint     commit_cycle;
    bit         l1_kill;
    bit         l1_shared;
    bit         l1_owner;
    bit         kill_supply_only;
    bit         killed;
    bit         shared;
    bit         owner;
    data_src_e  data_src;
    bit         to_memory;
    bit         l1_receives;
    bit         remote_receives;
    bit         remote_writes;
    bit         err;
    line_data_t data;
    bit         late_reported;
    longint     free_cycle;
    longint     first_beat_cycle;
    bit         line_owner;
    bit         supply_entry;
    bit         l1_snarf;
    notice_t    notice;
  } txn_t;

  // Line on its way from memory or a remote cache
  typedef struct {
    int         tid;
    line_data_t data;
    bit         err;
    longint     ready_cycle;
  } supply_t;

  typedef struct {
    int       agent;
    bus_cmd_e cmd;
    line_t    line;
    int       age;
  } remote_req_t;

  typedef struct {
    longint    due;
    bus_cmpl_t cmpl;
    line_t     line;
    bit        own_cbo;
  } cmpl_entry_t;

  typedef struct {
    line_t  line;
    longint due;
    bit     zero;
  } remote_write_t;

  // Kill of a dirty line that an eviction copy-out should explain
  typedef struct {
    line_t  line;
    longint deadline;
    string  name;
  } evict_kill_t;

  txn_t txn[TxnIds];
  int pipe[SnoopWindow];
  supply_t mem_queue[$];
  supply_t remote_queue[$];
  remote_req_t remote_reqs[$];
  cmpl_entry_t cmpl_queue[$];
  remote_write_t remote_writes[$];
  evict_kill_t evict_kills[$];

  int remote_owner[line_t];
  logic [15:0] remote_sharers[line_t];
  bit remote_open[line_t];
  bit remote_cbo_wait[line_t];
  longint l1_read_seen[line_t];
  longint last_remote_take[line_t];

  int l1_supply_pending;
  longint last_supply_done;
  int supply_entry_pending;
  longint last_supply_entry_done;
  int unsigned remote_pct;
  int unsigned mem_error_pct;
  line_t error_lines[$];

  // Lines whose requests from this cache the memory side kills at every commit
  line_t kill_lines[$];

  // Queue a request from a remote agent
  function automatic void remote_request(input int agent, input bus_cmd_e cmd, input line_t line);
    remote_req_t entry;
    entry.agent = agent;
    entry.cmd   = cmd;
    entry.line  = line;
    entry.age   = 0;
    remote_reqs.push_back(entry);
  endfunction

  function automatic bit agents_quiet();
    foreach (txn[tid]) if (txn[tid].busy) return 1'b0;
    return mem_queue.size() == 0 && remote_queue.size() == 0 && remote_reqs.size() == 0 &&
           cmpl_queue.size() == 0 && remote_writes.size() == 0;
  endfunction

  function automatic bit remote_quiet();
    return remote_reqs.size() == 0;
  endfunction

  function automatic int owner_of(input line_t line);
    if (!remote_owner.exists(line)) return 0;
    return remote_owner[line];
  endfunction

  function automatic logic [15:0] sharers_of(input line_t line);
    if (!remote_sharers.exists(line)) return '0;
    return remote_sharers[line];
  endfunction

  function automatic bit remote_busy(input line_t line);
    return remote_open.exists(line) && remote_open[line];
  endfunction

  function automatic bit cmd_moves_data(input bus_cmd_e cmd);
    return cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_CLEAN_SHARED, CMD_CLEAN_INVALID,
                       CMD_BACK_INVALIDATE};
  endfunction

  function automatic bit cmd_keeps_copy(input bus_cmd_e cmd);
    return cmd inside {CMD_READ_SHARED, CMD_CLEAN_SHARED};
  endfunction

  // Let a remote owner change some words of a line it now holds unique. It writes a few cycles
  // after it holds the data and kills requests to the line until then, as a cache would.
  function automatic void remote_write(input line_t line, input longint due, input bit zero = 1'b0);
    remote_write_t entry;
    entry.line = line;
    entry.due = due;
    entry.zero = zero;
    remote_open[line] = 1'b1;
    remote_writes.push_back(entry);
  endfunction

  function automatic void apply_remote_writes();
    for (int i = 0; i < remote_writes.size(); i++) begin
      line_t line;
      if (remote_writes[i].due > cycle) continue;
      line = remote_writes[i].line;
      if (remote_writes[i].zero) begin
        shadow_mem[line] = '0;
        note($sformatf("remote agent %0d zeroes line %h", owner_of(line), line));
      end else if (stim_range(StreamBus, 99) < cfg_remote_write_pct) begin
        int words;
        words = stim_range(StreamBus, 3, 1);
        for (int k = 0; k < words; k++) begin
          logic [2:0] word;
          word = 3'(stim_range(StreamBus, 7));
          shadow_write({line, word}, 8'hff, stim_dword(StreamBus));
        end
        note($sformatf("remote agent %0d writes line %h", owner_of(line), line));
      end
      remote_open[line] = 1'b0;
      remote_writes.delete(i);
      i--;
    end
  endfunction

  function automatic int free_tid();
    int start;
    start = stim_range(StreamBus, TxnIds - 1);
    for (int k = 0; k < TxnIds; k++) begin
      int tid;
      tid = (start + k) % TxnIds;
      // An ID is granted again no earlier than two cycles after it frees
      if (!txn[tid].busy && cycle + 1 >= txn[tid].free_cycle + 2) return tid;
    end
    return -1;
  endfunction

  function automatic bit line_in_window(input line_t line);
    for (int k = 0; k < SnoopWindow - 1; k++) begin
      if (pipe[k] >= 0 && txn[pipe[k]].snoop.line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit l1_read_recent(input line_t line, input longint since);
    return l1_read_seen.exists(line) && l1_read_seen[line] >= since;
  endfunction

  // Tell whether the supply entry may be taken by another transaction
  // The supply entry is busy from an owner answer of an O or M line until that transaction is
  // killed or its last beat is taken. Victim entries supply on their own and never count. The
  // last beat is allowed a few cycles, as the bench sees it taken a little after the cache.
  function automatic bit supply_busy(input int tid);
    if (supply_entry_pending > 0 || last_supply_entry_done + 4 >= cycle) return 1'b1;
    for (int k = 0; k < SnoopWindow; k++) begin
      if (pipe[k] >= 0 && pipe[k] != tid && txn[pipe[k]].line_owner && !txn[pipe[k]].l1_kill)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic txn_t blank_txn();
    txn_t entry;
    entry.busy = 1'b0;
    entry.snoop = '0;
    entry.bcast_cycle = 0;
    entry.commit_cycle = 0;
    entry.l1_kill = 1'b0;
    entry.l1_shared = 1'b0;
    entry.l1_owner = 1'b0;
    entry.kill_supply_only = 1'b0;
    entry.killed = 1'b0;
    entry.shared = 1'b0;
    entry.owner = 1'b0;
    entry.data_src = DATA_NONE;
    entry.to_memory = 1'b0;
    entry.l1_receives = 1'b0;
    entry.remote_receives = 1'b0;
    entry.remote_writes = 1'b0;
    entry.err = 1'b0;
    entry.data = '0;
    entry.late_reported = 1'b0;
    entry.free_cycle = -8;
    entry.first_beat_cycle = 0;
    entry.line_owner = 1'b0;
    entry.supply_entry = 1'b0;
    entry.l1_snarf = 1'b0;
    entry.notice = '{valid: 1'b0, line: '0};
    return entry;
  endfunction

  function automatic void free(input int tid, input longint at = cycle);
    txn[tid].busy = 1'b0;
    txn[tid].free_cycle = at;
  endfunction

  // Drop a remote request that no longer fits the line's state
  function automatic bit remote_valid(inout remote_req_t entry);
    int          owner;
    logic [15:0] sharers;
    owner   = owner_of(entry.line);
    sharers = sharers_of(entry.line);
    case (entry.cmd)
      CMD_READ_SHARED: return owner != entry.agent && !sharers[entry.agent];
      CMD_READ_UNIQUE: return owner != entry.agent;
      CMD_UPGRADE: begin
        if (owner == entry.agent) return 1'b0;
        if (!sharers[entry.agent]) entry.cmd = CMD_READ_UNIQUE;
        return 1'b1;
      end
      CMD_WRITE_BACK: return owner == entry.agent;
      default: return 1'b1;
    endcase
  endfunction

  // Make up one remote request for a hot line
  function automatic void remote_traffic();
    line_t        line;
    int           agent;
    int           owner;
    logic  [15:0] sharers;
    int           pick;
    if (hot_lines.size() == 0 || remote_reqs.size() >= 3) return;
    line = hot_lines[stim_range(StreamBus, hot_lines.size()-1)];
    foreach (remote_reqs[i]) if (remote_reqs[i].line == line) return;
    agent = stim_range(StreamBus, MaxCores - 1, 1);
    owner = owner_of(line);
    sharers = sharers_of(line);
    pick = stim_range(StreamBus, 99);
    if (owner != 0 && pick < 30) begin
      remote_request(owner, CMD_WRITE_BACK, line);
    end else if (sharers != '0 && pick < 45) begin
      for (int a = 1; a < MaxCores; a++) if (sharers[a]) agent = a;
      remote_request(agent, CMD_UPGRADE, line);
    end else if (pick < 70) begin
      remote_request(agent, CMD_READ_SHARED, line);
    end else if (pick < 85) begin
      remote_request(agent, CMD_READ_UNIQUE, line);
    end else if (pick < 90) begin
      remote_request(agent, CMD_CLEAN_SHARED, line);
    end else if (pick < 94) begin
      remote_request(agent, CMD_CLEAN_INVALID, line);
    end else if (pick < 97) begin
      remote_request(agent, CMD_MAKE_INVALID, line);
    end else begin
      remote_request(agent, CMD_MAKE_UNIQUE, line);
    end
  endfunction

  function automatic void clear_agents();
    foreach (txn[tid]) txn[tid] = blank_txn();
    for (int k = 0; k < SnoopWindow; k++) pipe[k] = -1;
    mem_queue.delete();
    remote_queue.delete();
    remote_reqs.delete();
    cmpl_queue.delete();
    remote_writes.delete();
    evict_kills.delete();
    remote_owner.delete();
    remote_sharers.delete();
    remote_open.delete();
    remote_cbo_wait.delete();
    l1_read_seen.delete();
    last_remote_take.delete();
    l1_supply_pending = 0;
    supply_entry_pending = 0;
    last_supply_entry_done = -100;
  endfunction

endpackage
