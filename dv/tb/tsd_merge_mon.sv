// L1 merge monitor

module tsd_merge_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_merge_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [   AgentW-1:0] agent_i,
    input bus_req_t                    l1_bus_req_i,
    input bus_snoop_t                  bus_l1_snoop_i,
    input bus_sresp_t                  l1_bus_sresp_i,
    input bus_commit_t                 bus_l1_commit_i,
    input bus_cmpl_t                   bus_l1_cmpl_i,
    input perf_event_t [PerfSlots-1:0] l1_perf_i
);

  bus_req_t             request_q;
  bus_req_t             last_valid_q [Mshrs];
  logic [LineAddrW-1:0] line_of_tid  [TxnIds];
  logic                 shared_of_tid[TxnIds];
  logic [LineAddrW-1:0] read_line_q;
  longint               read_seen_q;

  function automatic log_rec_t blank_record(log_kind_e kind);
    log_rec_t record;
    record.cycle = cycle;
    record.kind = kind;
    record.gid = 0;
    record.tag = '0;
    record.op = OP_LOAD;
    record.line = 0;
    record.commit = '0;
    record.tid = '0;
    record.beat = 1'b0;
    record.data = '0;
    record.status = RSP_OKAY;
    record.agent = agent_i;
    record.slot = 0;
    record.perf = '0;
    record.bus_req = '0;
    record.sresp = '0;
    return record;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      read_seen_q = -100;
      close_all_groups();
      for (int mshr = 0; mshr < Mshrs; mshr++) last_valid_q[mshr] = '0;
    end else begin
      // Log perform events with their source
      for (int slot = 0; slot < PerfSlots; slot++) begin
        if (l1_perf_i[slot].valid) begin
          if (log_events) begin
            log_rec_t record;
            record = blank_record(LogPerfRecord);
            record.gid = agent_i * ThreadsPerCore + l1_perf_i[slot].thread;
            record.tag = l1_perf_i[slot].tag;
            record.line = l1_perf_i[slot].addr >> (OffsetW - 3);
            record.data = l1_perf_i[slot].rdata;
            record.slot = slot;
            record.perf = l1_perf_i[slot];
            event_log.push_back(record);
          end
          if (slot_from_line_buffer(slot)) begin
            logic [LineAddrW-1:0] line;
            line = LineAddrW'(l1_perf_i[slot].addr >> (OffsetW - 3));
            line_buffer_events++;
            count_target(target_key(agent_i, line), cycle);
          end
        end
      end

      // Log each change of the bus request, and count requests that turn unique
      if (l1_bus_req_i != request_q) begin
        if (log_events) begin
          log_rec_t record;
          record = blank_record(LogRequest);
          record.line = l1_bus_req_i.line;
          record.bus_req = l1_bus_req_i;
          event_log.push_back(record);
        end
        if (l1_bus_req_i.valid && (l1_bus_req_i.src_tag < SrcTagW'(Mshrs))) begin
          bus_req_t held;
          held = last_valid_q[l1_bus_req_i.src_tag];
          if (held.valid && (held.line == l1_bus_req_i.line) && (held.cmd == CMD_READ_SHARED) &&
              (l1_bus_req_i.cmd == CMD_READ_UNIQUE)) begin
            unique_turns++;
          end
          last_valid_q[l1_bus_req_i.src_tag] = l1_bus_req_i;
          if (!request_q.valid || (request_q.line != l1_bus_req_i.line) ||
              (request_q.src_tag != l1_bus_req_i.src_tag)) begin
            close_group(target_key(agent_i, l1_bus_req_i.line));
          end
        end
      end
      request_q <= l1_bus_req_i;
      if (l1_bus_req_i.valid && (l1_bus_req_i.cmd == CMD_READ_SHARED)) begin
        read_line_q = l1_bus_req_i.line;
        read_seen_q = cycle;
      end

      // A commit on a line ends the target count of the entry before it
      if (bus_l1_commit_i.valid && !bus_l1_commit_i.killed) begin
        close_group(target_key(agent_i, bus_l1_commit_i.line));
      end

      // Log the memory side's acknowledgments to this L1
      if (log_events && bus_l1_cmpl_i.valid && (bus_l1_cmpl_i.dst == agent_i)) begin
        log_rec_t record;
        record = blank_record(LogCompletion);
        record.bus_req.src_tag = bus_l1_cmpl_i.src_tag;
        event_log.push_back(record);
      end

      // Answers, and snarfs: a shared answer to another agent's committed ReadShared while
      // this L1 waits with its own ReadShared for the line
      if (bus_l1_snoop_i.valid) begin
        line_of_tid[bus_l1_snoop_i.tid]   = bus_l1_snoop_i.line;
        shared_of_tid[bus_l1_snoop_i.tid] = 1'b0;
      end
      if (l1_bus_sresp_i.valid) begin
        shared_of_tid[l1_bus_sresp_i.tid] = l1_bus_sresp_i.shared;
        if (log_events) begin
          log_rec_t record;
          record = blank_record(LogAnswer);
          record.line = line_of_tid[l1_bus_sresp_i.tid];
          record.tid = l1_bus_sresp_i.tid;
          record.sresp = l1_bus_sresp_i;
          event_log.push_back(record);
        end
      end
      if (bus_l1_commit_i.valid && !bus_l1_commit_i.killed &&
          (bus_l1_commit_i.cmd == CMD_READ_SHARED) && (bus_l1_commit_i.src != agent_i) &&
          shared_of_tid[bus_l1_commit_i.tid] && (read_line_q == bus_l1_commit_i.line) &&
          (cycle - read_seen_q <= SnoopWindow)) begin
        snarfs++;
      end
    end
  end

endmodule
