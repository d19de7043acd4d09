// Kill rounds on a hot line

module tsd_hot_line_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
#(
    parameter int unsigned NumCores = 8,
    localparam int unsigned NumReq = NumCores + 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          answer_valid_t3_i,
    input logic        [      AgentW-1:0] answer_src_t3_i,
    input bus_sresp_t  [      NumReq-1:0] agent_sresp_i,
    input logic                          order_kill_t3_i,
    input bus_commit_t                   bus_commit_i
);

  localparam int unsigned Tags = 1 << SrcTagW;

  typedef struct {
    bit              active;
    longint unsigned line;
    bus_cmd_e        cmd;
    int unsigned     rounds;
    longint          first_kill;
    string           passers;
  } track_t;

  track_t track[NumCores][Tags];
  bit          conflict_t4;
  bit          order_kill_t4;
  bit [NumReq-1:0] shared_t4;

  // Count, per request, the transactions of other agents that take its line from its first kill
  // on a line conflict to its own commit. The transaction that held the line at that kill is the
  // first round.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (track[a, t]) track[a][t].active = 1'b0;
      conflict_t4   = 1'b0;
      order_kill_t4 = 1'b0;
      shared_t4     = '0;
    end else begin
      if (bus_commit_i.valid) take_commit();
      classify();
    end
  end

  // Take the commit with the answers registered at T+3
  function automatic void take_commit();
    int src;
    int tag;
    longint unsigned line;
    begin
      src  = int'(bus_commit_i.src);
      tag  = int'(bus_commit_i.src_tag);
      line = longint'(bus_commit_i.line);

      // Take the requester's own outcome
      if (src < NumCores) begin
        if (track[src][tag].active && (track[src][tag].line != line)) begin
          track[src][tag].active = 1'b0;
          hot_requests_gone++;
        end
        if (bus_commit_i.killed && order_kill_t4) hot_order_kills++;
        if (bus_commit_i.killed && conflict_t4) begin
          hot_conflict_kills++;
          if (!track[src][tag].active) begin
            track[src][tag] = '{active: 1'b1, line: line, cmd: bus_commit_i.cmd, rounds: 1,
                                first_kill: cycle, passers: "holder"};
            hot_requests_killed++;
          end
        end else if (!bus_commit_i.killed && track[src][tag].active) begin
          finish(src, tag);
        end
      end

      // Count a round lost by every other request waiting on the line
      if (!bus_commit_i.killed) begin
        for (int a = 0; a < NumCores; a++) begin
          if (a == src) continue;
          for (int t = 0; t < Tags; t++) begin
            if (!track[a][t].active || (track[a][t].line != line)) continue;
            if (src >= NumCores) begin
              hot_mem_passes++;
              continue;
            end

            // A ReadShared that answers shared to another ReadShared of its line has snarfed it
            if ((track[a][t].cmd == CMD_READ_SHARED) && (bus_commit_i.cmd == CMD_READ_SHARED) &&
                shared_t4[a]) begin
              track[a][t].active = 1'b0;
              hot_snarfs++;
              continue;
            end
            track[a][t].rounds++;
            if (bus_commit_i.cmd == CMD_WRITE_BACK) hot_wb_passes++;
            track[a][t].passers = $sformatf("%s, L1 %0d %s", track[a][t].passers, src,
                                            bus_commit_i.cmd.name());
            hot_passes++;
          end
        end
      end
    end
  endfunction

  // Classify each kill at T+3: another L1 or the fabric's order killed it for its line
  function automatic void classify();
    conflict_t4   = order_kill_t3_i;
    order_kill_t4 = order_kill_t3_i;
    shared_t4     = '0;
    if (answer_valid_t3_i) begin
      for (int a = 0; a < NumReq; a++) begin
        shared_t4[a] = agent_sresp_i[a].valid && agent_sresp_i[a].shared;
        if ((a < NumCores) && (a != int'(answer_src_t3_i)) && agent_sresp_i[a].valid &&
            agent_sresp_i[a].kill) begin
          conflict_t4 = 1'b1;
        end
      end
    end
  endfunction

  function automatic void finish(int src, int tag);
    track[src][tag].active = 1'b0;
    hot_requests_done++;
    hot_round_counts[track[src][tag].rounds]++;
    if (track[src][tag].rounds > hot_rounds_most) begin
      hot_rounds_most = track[src][tag].rounds;
      hot_rounds_worst = $sformatf(
          "L1 %0d tag %0d line 0x%0x, first kill in cycle %0d, commit in cycle %0d: %s", src, tag,
          track[src][tag].line, track[src][tag].first_kill, cycle, track[src][tag].passers);
    end
  endfunction

endmodule
