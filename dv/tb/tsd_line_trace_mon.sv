// Line trace monitor

module tsd_line_trace_mon
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic   [AgentW-1:0] agent_i,

    // Pass in S2 and its outcome
    input tp_pass_t            s2_pass_i,
    input tp_look_t            s2_look_i,
    input pass_out_e           s2_outcome_i,
    input wait_e               s2_wait_i,
    input logic                s2_alloc_i,
    input logic                s2_merge_i,
    input logic                s2_upgrade_i,
    input logic                s2_cbo_alloc_i,
    input logic                s2_held_off_i,

    // State writes of the pass, the snoop pipeline and the MSHR file
    input l1_state_wr_t        tp_state_wr_i,
    input l1_state_wr_t        sp_state_wr_i,
    input l1_state_wr_t        mf_state_wr_i,
    input l1_victim_t          tp_wb_victim_s2_i,

    // Bus side of the L1
    input bus_req_t            l1_bus_req_i,
    input bus_snoop_t          bus_l1_snoop_i,
    input bus_sresp_t          l1_bus_sresp_i,
    input bus_commit_t         bus_l1_commit_i,
    input bus_beat_t           l1_bus_beat_i,
    input logic                bus_l1_beat_ready_i,
    input bus_beat_t           bus_l1_beat_i,

    // Performs
    input perf_event_t [PerfSlots-1:0] l1_perf_i
);

  logic [TxnIdW-1:0] snoop_tid[$];
  bit                line_tid[int unsigned];

  // Take the traced line from the plusarg
  initial begin
    longint unsigned line;
    if ($value$plusargs("trace_line=%h", line)) trace_line = line;
  end

  function automatic bit traced(longint unsigned line);
    return (trace_line >= 0) && (line == longint'(trace_line));
  endfunction

  function automatic bit traced_set(logic [IndexW-1:0] set);
    return (trace_line >= 0) && (set == IndexW'(trace_line));
  endfunction

  // Print every event of the traced line seen by this L1
  always @(posedge clk_i) begin
    if (rst_ni && (trace_line >= 0)) begin
      if (s2_pass_i.valid && traced(line_of_word(s2_pass_i.word))) begin
        $display("trace [%0d] L1 %0d S2 %s %s thread %0d q %0d sb %0d way %0d hit %0d %s mshr %0d/%0d -> %s %s%s%s%s%s%s",
                 cycle, agent_i, s2_pass_i.kind.name(), s2_pass_i.op.name(), s2_pass_i.thread,
                 s2_pass_i.qidx, s2_pass_i.sbidx, s2_pass_i.way, s2_look_i.hit,
                 s2_look_i.hit_state.name(), s2_look_i.mshr_hit, s2_look_i.mshr_idx,
                 s2_outcome_i.name(), s2_wait_i.name(), s2_alloc_i ? " alloc" : "",
                 s2_merge_i ? " merge" : "", s2_upgrade_i ? " upgrade" : "",
                 s2_cbo_alloc_i ? " cbo" : "", s2_held_off_i ? " held-off" : "",
                 (s2_pass_i.kind == PASS_DRAIN) ? $sformatf(" data 0x%016x be %02x",
                                                            s2_pass_i.data, s2_pass_i.be) : "");
      end
      if (tp_state_wr_i.valid && traced_set(tp_state_wr_i.set)) begin
        $display("trace [%0d] L1 %0d pass writes way %0d %s", cycle, agent_i, tp_state_wr_i.way,
                 tp_state_wr_i.state.name());
      end
      if (sp_state_wr_i.valid && traced_set(sp_state_wr_i.set)) begin
        $display("trace [%0d] L1 %0d snoop writes way %0d %s", cycle, agent_i, sp_state_wr_i.way,
                 sp_state_wr_i.state.name());
      end
      if (mf_state_wr_i.valid && traced_set(mf_state_wr_i.set)) begin
        $display("trace [%0d] L1 %0d MSHR writes way %0d %s", cycle, agent_i, mf_state_wr_i.way,
                 mf_state_wr_i.state.name());
      end
      if (tp_wb_victim_s2_i.valid && traced(tp_wb_victim_s2_i.line)) begin
        $display("trace [%0d] L1 %0d victim way %0d %s", cycle, agent_i, tp_wb_victim_s2_i.way,
                 tp_wb_victim_s2_i.state.name());
      end
      if (l1_bus_req_i.valid && traced(l1_bus_req_i.line) && bus_l1_snoop_i.valid
          && (bus_l1_snoop_i.src == agent_i) && (bus_l1_snoop_i.line == l1_bus_req_i.line)) begin
        $display("trace [%0d] L1 %0d granted %s tag %0d", cycle, agent_i,
                 l1_bus_req_i.cmd.name(), l1_bus_req_i.src_tag);
      end
      if (bus_l1_snoop_i.valid && traced(bus_l1_snoop_i.line)) begin
        snoop_tid.push_back(bus_l1_snoop_i.tid);
      end
      if (l1_bus_sresp_i.valid && (l1_bus_sresp_i.shared || l1_bus_sresp_i.owner
                                   || l1_bus_sresp_i.kill)
          && (snoop_tid.size() > 0) && (l1_bus_sresp_i.tid == snoop_tid[0])) begin
        $display("trace [%0d] L1 %0d answers tid %0d shared %0d owner %0d kill %0d", cycle,
                 agent_i, l1_bus_sresp_i.tid, l1_bus_sresp_i.shared, l1_bus_sresp_i.owner,
                 l1_bus_sresp_i.kill);
      end
      if (bus_l1_commit_i.valid && traced(bus_l1_commit_i.line)) begin
        if (snoop_tid.size() > 0) void'(snoop_tid.pop_front());
        if (agent_i == 0) begin
          $display("trace [%0d] commit %s src %0d tag %0d tid %0d killed %0d shared %0d owner %0d",
                   cycle, bus_l1_commit_i.cmd.name(), bus_l1_commit_i.src,
                   bus_l1_commit_i.src_tag, bus_l1_commit_i.tid, bus_l1_commit_i.killed,
                   bus_l1_commit_i.shared, bus_l1_commit_i.owner);
        end
        if (!bus_l1_commit_i.killed) line_tid[bus_l1_commit_i.tid] = 1'b1;
      end else if (bus_l1_commit_i.valid && line_tid.exists(bus_l1_commit_i.tid)) begin
        line_tid.delete(bus_l1_commit_i.tid);
      end
      if (l1_bus_beat_i.valid && bus_l1_beat_ready_i && line_tid.exists(l1_bus_beat_i.tid)) begin
        $display("trace [%0d] L1 %0d sends beat %0d tid %0d data 0x%0x", cycle, agent_i,
                 l1_bus_beat_i.beat, l1_bus_beat_i.tid, l1_bus_beat_i.data);
      end
      if ((agent_i == 0) && bus_l1_beat_i.valid && line_tid.exists(bus_l1_beat_i.tid)) begin
        $display("trace [%0d] beat %0d tid %0d data 0x%0x", cycle, bus_l1_beat_i.beat,
                 bus_l1_beat_i.tid, bus_l1_beat_i.data);
      end
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf_i[slot].valid && traced(line_of_word(l1_perf_i[slot].addr))) begin
          $display("trace [%0d] L1 %0d perform %s thread %0d word %0d be %02x wdata 0x%016x rdata 0x%016x",
                   cycle, agent_i, l1_perf_i[slot].kind.name(), l1_perf_i[slot].thread,
                   l1_perf_i[slot].addr[WordSelW-1:0], l1_perf_i[slot].be,
                   l1_perf_i[slot].wdata, l1_perf_i[slot].rdata);
        end
      end
    end
  end

endmodule
