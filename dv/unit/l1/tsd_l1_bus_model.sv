// L1 bus fabric model

module tsd_l1_bus_model
  import tsd_pkg::*;
  import tsd_l1_tb_pkg::*;
  import tsd_l1_agents_pkg::*;
  import tsd_l1_commit_pkg::*;
  import tsd_stim_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  bus_req_t    l1_bus_req_i,
    output logic        bus_l1_grant_o,
    output bus_snoop_t  bus_l1_snoop_o,
    input  bus_sresp_t  l1_bus_sresp_i,
    output bus_commit_t bus_l1_commit_o,
    input  bus_beat_t   l1_bus_beat_i,
    output logic        bus_l1_beat_ready_o,
    output bus_beat_t   bus_l1_beat_o,
    output bus_cmpl_t   bus_l1_cmpl_o
);

  bus_req_t  l1_req_q;
  int        l1_req_discard;
  beat_src_e beat_grant;
  beat_src_e beat_mid;
  int        beat_mid_tid;
  bit        l1_first;

  // Take this cycle's beat and broadcast it in the next
  function automatic bus_beat_t take_beat();
    bus_beat_t beat;
    beat = '0;
    case (beat_grant)
      BEAT_L1: begin
        if (beat_mid == BEAT_L1) begin
          check(
              l1_bus_beat_i.valid && l1_bus_beat_i.beat && l1_bus_beat_i.tid == TxnIdW'(beat_mid_tid),
              $sformatf("second beat of tid %0d not presented right after the first", beat_mid_tid
              ));
        end
        if (l1_bus_beat_i.valid) begin
          int tid;
          beat = l1_bus_beat_i;
          tid  = int'(beat.tid);
          if (!(txn[tid].busy && txn[tid].data_src == DATA_L1 && txn[tid].commit_cycle > 0)) begin
            check(1'b0, $sformatf("beat for tid %0d that this cache does not source", tid));
          end else begin
            check(beat.beat == (beat_mid == BEAT_L1), $sformatf(
                  "beat %0d of tid %0d out of order", beat.beat, tid));
            check(
                beat.data == txn[tid].data[beat.beat*BeatW+:BeatW] && !beat.err && beat.poison == '0,
                $sformatf(
                "beat %0d of tid %0d (%s line %h) data %h, expected %h",
                beat.beat,
                tid,
                txn[tid].snoop.cmd.name(),
                txn[tid].snoop.line,
                beat.data,
                txn[tid].data[beat.beat*BeatW+:BeatW]
                ));
          end
        end
      end
      BEAT_MEM, BEAT_REMOTE: begin
        supply_t supply;
        supply = (beat_grant == BEAT_MEM) ? mem_queue[0] : remote_queue[0];
        beat.valid = 1'b1;
        beat.tid = TxnIdW'(supply.tid);
        beat.beat = (beat_mid != BEAT_NONE);
        beat.err = supply.err;
        beat.data = supply.data[beat.beat*BeatW+:BeatW];
        if (beat.beat) begin
          if (beat_grant == BEAT_MEM) void'(mem_queue.pop_front());
          else void'(remote_queue.pop_front());
        end
      end
      default: ;
    endcase
    if (beat.valid)
      note($sformatf("bus beat %0d tid %0d from %s", beat.beat, beat.tid, beat_grant.name()));
    if (beat.valid && !beat.beat) begin
      beat_mid = beat_grant;
      beat_mid_tid = int'(beat.tid);
    end else begin
      if (beat.valid && beat.beat) finish_data(int'(beat.tid));
      beat_mid = BEAT_NONE;
    end
    return beat;
  endfunction

  // Choose the beat source of the next cycle
  function automatic beat_src_e choose_beat();
    beat_src_e candidates[$];
    if (beat_mid != BEAT_NONE) return beat_mid;
    if (mem_queue.size() > 0 && mem_queue[0].ready_cycle <= cycle + 1 && !cfg_hold_mem_data) begin
      candidates.push_back(BEAT_MEM);
    end
    if (remote_queue.size() > 0 && remote_queue[0].ready_cycle <= cycle + 1 && !cfg_hold_remote_data) begin
      candidates.push_back(BEAT_REMOTE);
    end
    if (l1_supply_pending > 0 && stim_range(StreamBus, 99) < cfg_beat_ready_pct)
      candidates.push_back(BEAT_L1);
    if (candidates.size() == 0) return BEAT_NONE;
    return candidates[stim_range(StreamBus, candidates.size()-1)];
  endfunction

  // Grant one request for a broadcast in the next cycle
  function automatic int arbitrate();
    int         tid;
    int         pick;
    bit         l1_ok;
    bus_snoop_t snoop;
    notice_t    notice;
    snoop = '0;
    notice = '{valid: 1'b0, line: '0};
    if (stim_range(StreamBus, 99) >= cfg_grant_pct) return -1;
    tid = free_tid();
    if (tid < 0) return -1;
    l1_ok = l1_req_q.valid && !line_in_window(l1_req_q.line) &&
        !(cfg_hold_l1_writeback && l1_req_q.cmd == CMD_WRITE_BACK) &&
        !(cfg_hold_l1_reads && l1_req_q.cmd != CMD_WRITE_BACK);
    pick = -1;
    foreach (remote_reqs[i]) begin
      remote_req_t entry;
      if (line_in_window(remote_reqs[i].line) || remote_busy(remote_reqs[i].line)) continue;
      entry = remote_reqs[i];
      if (!remote_valid(entry)) begin
        remote_reqs.delete(i);
        break;
      end
      remote_reqs[i] = entry;
      pick = i;
      break;
    end
    if (l1_ok && (pick < 0 || l1_first)) begin
      snoop.valid = 1'b1;
      snoop.src = AgentId;
      snoop.src_tag = l1_req_q.src_tag;
      snoop.cmd = l1_req_q.cmd;
      snoop.line = l1_req_q.line;
      notice = '{valid: l1_req_q.victim_valid, line: l1_req_q.victim_line};
      grant_notices[l1_req_q.line].push_back(notice);
      l1_req_discard = 2;
    end else if (pick >= 0) begin
      snoop.valid = 1'b1;
      snoop.src = AgentW'(remote_reqs[pick].agent);
      snoop.src_tag = SrcTagW'(remote_reqs[pick].cmd == CMD_WRITE_BACK ? SrcTagWbBase : 0);
      snoop.cmd = remote_reqs[pick].cmd;
      snoop.line = remote_reqs[pick].line;
      remote_reqs.delete(pick);
    end else begin
      return -1;
    end
    l1_first = !l1_first;
    snoop.tid = TxnIdW'(tid);
    txn[tid] = blank_txn();
    txn[tid].busy = 1'b1;
    txn[tid].snoop = snoop;
    txn[tid].notice = notice;
    txn[tid].bcast_cycle = cycle + 1;
    return tid;
  endfunction

  // Watch what this cache asks for
  function automatic void observe_request();
    line_t line;
    if (!l1_bus_req_i.valid) return;
    line = l1_bus_req_i.line;
    if (l1_bus_req_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE}) l1_read_seen[line] = cycle;

    // A notice comes only with a miss, and names another line of the same set
    req_notice[line] = '{valid: l1_bus_req_i.victim_valid, line: l1_bus_req_i.victim_line};
    if (l1_bus_req_i.victim_valid) begin
      check(l1_bus_req_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_MAKE_UNIQUE},
            $sformatf("%s of line %h carries notice %h", l1_bus_req_i.cmd.name(), line,
                      l1_bus_req_i.victim_line));
      check(l1_bus_req_i.victim_line != line &&
            set_of_line(l1_bus_req_i.victim_line) == set_of_line(line),
            $sformatf("request for line %h carries notice %h of another set or itself", line,
                      l1_bus_req_i.victim_line));
    end
    if (l1_bus_req_i.cmd == CMD_WRITE_BACK) begin
      foreach (evict_kills[i]) begin
        if (evict_kills[i].line == line) begin
          evict_kills.delete(i);
          break;
        end
      end
    end
    if (l1_bus_req_i.cmd == CMD_WRITE_BACK && wb_of(line) == WB_NONE) begin
      bit raced;
      raced = last_remote_take.exists(line) && last_remote_take[line] + 4 >= cycle;
      check(state_of(line) inside {MS_M, MS_O} || raced, $sformatf(
            "writeback requested for line %h held %s", line, state_of(line).name()));
      if (state_of(line) inside {MS_M, MS_O}) begin
        l1_wb[line] = WB_UNORDERED;
        l1_state[line] = MS_I;
      end
    end
  endfunction

  // Measure how long this cache takes to present the first beat it owes
  function automatic void measure_supply();
    int tid;
    if (!l1_bus_beat_i.valid || l1_bus_beat_i.beat) return;
    tid = int'(l1_bus_beat_i.tid);
    if (!txn[tid].busy || txn[tid].data_src != DATA_L1 || txn[tid].commit_cycle == 0) return;
    if (txn[tid].first_beat_cycle == 0) begin
      txn[tid].first_beat_cycle = cycle;
      if (cycle - txn[tid].commit_cycle > max_supply_delay)
        max_supply_delay = cycle - txn[tid].commit_cycle;
    end
  endfunction

  function automatic void check_deadlines();
    while (evict_kills.size() > 0 && evict_kills[0].deadline < cycle) begin
      check(1'b0, $sformatf(
            "%s killed with the line stable and no eviction followed", evict_kills[0].name));
      void'(evict_kills.pop_front());
    end
    foreach (txn[tid]) begin
      if (txn[tid].busy && txn[tid].data_src == DATA_L1 && !txn[tid].late_reported &&
          cycle - txn[tid].commit_cycle > longint'(cfg_supply_bound)) begin
        txn[tid].late_reported = 1'b1;
        check(1'b0, $sformatf(
              "no data from this cache for tid %0d (%s line %h) after %0d cycles",
              tid,
              txn[tid].snoop.cmd.name(),
              txn[tid].snoop.line,
              cfg_supply_bound
              ));
      end
    end
  endfunction

  function automatic void clear();
    clear_agents();
    l1_req_q = '0;
    l1_req_discard = 0;
    beat_grant = BEAT_NONE;
    beat_mid = BEAT_NONE;
  endfunction

  initial begin
    agent_id = AgentId;
    clear();
  end

  // Run one bus cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear();
      bus_l1_grant_o <= 1'b0;
      bus_l1_snoop_o <= '0;
      bus_l1_commit_o <= '0;
      bus_l1_beat_ready_o <= 1'b0;
      bus_l1_beat_o <= '0;
      bus_l1_cmpl_o <= '0;
    end else begin
      int          tid;
      bus_commit_t commit;
      bus_beat_t   beat;
      bus_cmpl_t   cmpl;

      if (cfg_hold_l1_writeback || cfg_hold_l1_reads || cfg_hold_mem_data || cfg_hold_cmpl ||
          cfg_hold_remote_data) begin
        held_cycles++;
      end
      if (cfg_mem_latency_max > max_mem_latency) max_mem_latency = cfg_mem_latency_max;
      apply_remote_writes();
      check_sresp(pipe[SnoopWindow-2], l1_bus_sresp_i);
      apply_commit(pipe[SnoopWindow-1]);
      beat = take_beat();
      observe_request();
      measure_supply();
      check_deadlines();

      commit = make_commit(pipe[SnoopWindow-2]);
      beat_grant = choose_beat();

      cmpl = '0;
      if (cmpl_queue.size() > 0 && cmpl_queue[0].due <= cycle + 1 && !cfg_hold_cmpl) begin
        cmpl = cmpl_queue[0].cmpl;
        if (cmpl.dst == AgentId) begin
          if (cmpl_queue[0].own_cbo) l1_txn_open[cmpl_queue[0].line] = 1'b0;
          l1_wb[cmpl_queue[0].line] = WB_NONE;
          l1_strict_until[cmpl_queue[0].line] = cycle + 1;
          l1_loose_until[cmpl_queue[0].line] = cycle + 4;
        end else begin
          remote_open[cmpl_queue[0].line] = 1'b0;
          remote_cbo_wait[cmpl_queue[0].line] = 1'b0;
        end
        void'(cmpl_queue.pop_front());
      end

      if (remote_pct > 0 && stim_range(StreamBus, 99) < remote_pct) remote_traffic();
      tid = arbitrate();
      for (int k = SnoopWindow - 1; k > 0; k--) pipe[k] = pipe[k-1];
      pipe[0] = tid;
      if (tid >= 0) begin
        note($sformatf(
             "bus broadcast %s tid %0d agent %0d line %h",
             txn[tid].snoop.cmd.name(),
             tid,
             txn[tid].snoop.src,
             txn[tid].snoop.line
             ));
      end

      if (l1_req_discard > 0) begin
        l1_req_q = '0;
        l1_req_discard--;
      end else begin
        l1_req_q = l1_bus_req_i;
      end

      bus_l1_grant_o <= tid >= 0 && txn[tid].snoop.src == AgentId;
      bus_l1_snoop_o <= tid >= 0 ? txn[tid].snoop : '0;
      bus_l1_commit_o <= commit;
      bus_l1_beat_ready_o <= beat_grant == BEAT_L1;
      bus_l1_beat_o <= beat;
      bus_l1_cmpl_o <= cmpl;
    end
  end

  // Check that this cache stays quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      check(!l1_bus_req_i.valid && !l1_bus_beat_i.valid, "bus port active in reset");
    end
  end

endmodule
