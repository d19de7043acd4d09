// L2 load monitor

module tsd_l2_load_mon
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input bus_req_t    mem_bus_req_i,
    input bus_req_t    mem_bus_next_i,
    input logic        bus_mem_grant_i,
    input bus_snoop_t  bus_mem_snoop_i,
    input bus_commit_t bus_mem_commit_i,
    input logic [L2Banks-1:0] bank_req_valid_i,
    input logic [L2Banks-1:0] bank_req_taken_i
);

  longint unsigned requests;
  longint unsigned request_waits;
  longint unsigned bank_waits[L2Banks];
  longint unsigned back_grants_adjacent;
  longint unsigned back_commits;
  longint unsigned back_held;
  longint unsigned back_kills;
  longint unsigned reads_again;
  bit              grant_last;
  longint unsigned window_requests;
  longint unsigned window_adjacent;
  longint unsigned window_waits;
  longint unsigned window_cycles;
  longint unsigned window_reads;
  longint unsigned window_read_kills;
  longint unsigned window_broadcasts;
  bit              lost[MaxCores][longint unsigned];

  // Count the queued BackInvalidates still waiting, so that a test can reset on them. The head
  // leaves at the end of the cycle in which its grant is seen, so it no longer counts then.
  always @* begin
    tsd_dv_pkg::back_queued_now =
        int'(mem_bus_req_i.valid && (mem_bus_req_i.cmd == CMD_BACK_INVALIDATE) && !bus_mem_grant_i) +
        int'(mem_bus_req_i.valid && mem_bus_next_i.valid &&
             (mem_bus_next_i.cmd == CMD_BACK_INVALIDATE));
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_last = 1'b0;
    end else begin
      // Count memory-side requests and the cycles they wait for a grant
      if (mem_bus_req_i.valid && !bus_mem_grant_i) request_waits++;
      if (bus_mem_grant_i) requests++;
      if (bus_mem_grant_i && grant_last) back_grants_adjacent++;
      if (tsd_dv_pkg::perf_window) begin
        window_cycles++;
        if (mem_bus_req_i.valid && !bus_mem_grant_i) window_waits++;
        if (bus_mem_grant_i) window_requests++;
        if (bus_mem_grant_i && grant_last) window_adjacent++;
        if (bus_mem_snoop_i.valid) window_broadcasts++;
        if (bus_mem_commit_i.valid && (bus_mem_commit_i.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE})) begin
          if (bus_mem_commit_i.killed) window_read_kills++;
          else window_reads++;
        end
      end
      grant_last = bus_mem_grant_i;
      for (int b = 0; b < L2Banks; b++) begin
        if (bank_req_valid_i[b] && !bank_req_taken_i[b]) bank_waits[b]++;
      end

      if (bus_mem_snoop_i.valid && (bus_mem_snoop_i.cmd == CMD_BACK_INVALIDATE)) begin
        tsd_dv_pkg::back_broadcasts++;
      end

      // Count BackInvalidates and the lines they take from an L1
      if (bus_mem_commit_i.valid && (bus_mem_commit_i.cmd == CMD_BACK_INVALIDATE)) begin
        if (bus_mem_commit_i.killed) begin
          back_kills++;
        end else begin
          back_commits++;
          for (int core = 0; core < MaxCores; core++) begin
            logic [IndexW-1:0] set;
            set = bus_mem_commit_i.line[IndexW-1:0];
            for (int way = 0; way < Ways; way++) begin
              if (tsd_inclusion_pkg::l1_holds[core][set][way] &&
                  (tsd_inclusion_pkg::l1_line[core][set][way] == bus_mem_commit_i.line)) begin
                back_held++;
                lost[core][bus_mem_commit_i.line] = 1'b1;
              end
            end
          end
        end
      end

      // Count reads of a line that a BackInvalidate took from the same L1
      if (bus_mem_snoop_i.valid && (bus_mem_snoop_i.src < AgentW'(MaxCores)) &&
          ((bus_mem_snoop_i.cmd == CMD_READ_SHARED) || (bus_mem_snoop_i.cmd == CMD_READ_UNIQUE)) &&
          lost[bus_mem_snoop_i.src].exists(bus_mem_snoop_i.line)) begin
        reads_again++;
        lost[bus_mem_snoop_i.src].delete(bus_mem_snoop_i.line);
      end
    end
  end

  final begin
    if (window_cycles != 0) begin
      $display("l2 window: %0d memory-side grants in %0d cycles, %0d right after another, %0d wait cycles",
               window_requests, window_cycles, window_adjacent, window_waits);
      $display("l2 window: %0d broadcasts, %0d reads committed, %0d killed",
               window_broadcasts, window_reads, window_read_kills);
    end
    $display("l2 load: %0d BackInvalidates committed, %0d killed, %0d took a line an L1 held",
             back_commits, back_kills, back_held);
    $display("l2 load: %0d reads of a line a BackInvalidate took from the same L1",
             reads_again);
    $display("l2 load: %0d memory-side grants, %0d of them right after another, %0d wait cycles",
             requests, back_grants_adjacent, request_waits);
    $display("l2 load: bank request wait cycles %0d %0d %0d %0d", bank_waits[0], bank_waits[1],
             bank_waits[2], bank_waits[3]);
  end

endmodule
