// Slot reservations by requesting agent

module tsd_slot_rsv
  import tsd_pkg::*;
#(
  parameter int unsigned Agents = MaxCores,
  parameter int unsigned HoldCycles = 32,
  parameter int unsigned IdleCycles = 255
) (
  input logic clk_i,
  input logic rst_ni,

  // Request that needs a slot, and its kill for want of one
  input logic                 client_rsv_valid_i,
  input logic [   AgentW-1:0] client_rsv_src_i,
  input logic [  SrcTagW-1:0] client_rsv_src_tag_i,
  input logic [LineAddrW-1:0] client_rsv_line_i,
  input bus_cmd_e             client_rsv_cmd_i,
  input logic                 client_rsv_want_i,

  // Every broadcast of an L1, whatever its command and destination
  input logic               client_rsv_seen_i,
  input logic [ AgentW-1:0] client_rsv_seen_src_i,
  input logic [SrcTagW-1:0] client_rsv_seen_src_tag_i,

  // Commit of a reserved request's transaction, and every commit on the bus
  input logic        client_rsv_done_i,
  input bus_commit_t client_rsv_commit_i,

  // The request's own reservation, and the slots held for all of them
  output logic                       rsv_client_match_o,
  output logic                       rsv_client_hold_o,
  output logic [$clog2(Agents+1)-1:0] rsv_client_holds_o,

  // Events for the bound checker and monitors
  output logic              rsv_client_set_o,
  output logic [Agents-1:0] rsv_client_expire_o,
  output logic [Agents-1:0] rsv_client_gone_o
);

  localparam int unsigned AgentIdxW = $clog2(Agents);
  localparam int unsigned TimerW = $clog2(((IdleCycles > HoldCycles) ? IdleCycles : HoldCycles) + 1);
  localparam int unsigned HoldsW = $clog2(Agents + 1);
  localparam logic [TimerW-1:0] Limit = TimerW'(IdleCycles);
  localparam logic [TimerW-1:0] Hold = TimerW'(HoldCycles);

  localparam int unsigned Tags = 1 << SrcTagW;

  typedef struct packed {
    logic [SrcTagW-1:0]   src_tag;
    logic [LineAddrW-1:0] line;
    logic                 give;
  } rsv_entry_t;

  logic        [   Agents-1:0] valid_q;
  rsv_entry_t                  entry_q  [Agents];
  logic        [     Tags-1:0] since_q  [Agents];
  logic        [   TimerW-1:0] idle_q   [Agents];
  logic        [   TimerW-1:0] age_q    [Agents];
  logic        [   Agents-1:0] hold;
  logic        [   Agents-1:0] set;
  logic        [   Agents-1:0] done;
  logic        [   Agents-1:0] seen;
  logic        [   Agents-1:0] expire;
  logic        [   Agents-1:0] reused;
  logic        [   Agents-1:0] served;
  logic        [   Agents-1:0] stale;
  logic        [   Agents-1:0] ended;
  logic        [   Agents-1:0] gone;
  logic                        tag_same;
  logic                        line_same;
  logic                        commit_ok;
  logic                        agent_ok;
  logic        [AgentIdxW-1:0] agent;
  logic                        seen_ok;
  logic        [AgentIdxW-1:0] seen_agent;

  assign agent_ok   = client_rsv_src_i < AgentW'(Agents);
  assign agent      = AgentIdxW'(client_rsv_src_i);
  assign seen_ok    = client_rsv_seen_i && (client_rsv_seen_src_i < AgentW'(Agents));
  assign seen_agent = AgentIdxW'(client_rsv_seen_src_i);

  // Match the request against its agent's reservation
  assign tag_same  = entry_q[agent].src_tag == client_rsv_src_tag_i;
  assign line_same = entry_q[agent].line == client_rsv_line_i;
  assign rsv_client_match_o = client_rsv_valid_i && agent_ok && valid_q[agent] && tag_same &&
                              line_same;
  assign commit_ok = client_rsv_commit_i.valid && !client_rsv_commit_i.killed;
  assign rsv_client_hold_o  = rsv_client_match_o && hold[agent];

  // Decode the events of each agent
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      hold[a]   = valid_q[a] && (age_q[a] == Hold);
      seen[a]   = rsv_client_match_o && (agent == AgentIdxW'(a));
      done[a]   = client_rsv_done_i && (client_rsv_commit_i.src == AgentW'(a)) &&
                  (client_rsv_commit_i.src_tag == entry_q[a].src_tag) &&
                  (client_rsv_commit_i.line == entry_q[a].line);
      expire[a] = valid_q[a] && (idle_q[a] == Limit);

      // An L1 has one request per line, and a requester tag names one entry. A request of the
      // agent that shares only one of the two shows that the reserved request has finished.
      reused[a] = client_rsv_valid_i && agent_ok && (agent == AgentIdxW'(a)) && valid_q[a] &&
                  (tag_same != line_same);

      // A waiting WriteBack gives its line up to any other command but a ReadShared, and does
      // not come back
      served[a] = valid_q[a] && commit_ok && (client_rsv_commit_i.src != AgentW'(a)) &&
                  (client_rsv_commit_i.line == entry_q[a].line) && entry_q[a].give &&
                  (client_rsv_commit_i.cmd != CMD_READ_SHARED);

      // The L1 bus port grants every other entry at most once while a killed request waits for
      // its retry. A second broadcast of one entry, or any of the reserved entry on other
      // business, shows that the reserved request ended without a commit, for example by a
      // snarf, and left its entry free.
      stale[a]  = seen_ok && (seen_agent == AgentIdxW'(a)) && valid_q[a] && !seen[a] &&
                  ((client_rsv_seen_src_tag_i == entry_q[a].src_tag) ||
                   since_q[a][client_rsv_seen_src_tag_i]);
      ended[a]  = stale[a] && !reused[a];

      gone[a]   = reused[a] || served[a] || ended[a];
      set[a]    = client_rsv_want_i && agent_ok && (agent == AgentIdxW'(a)) &&
                  (!valid_q[a] || reused[a] || ended[a]);
    end
  end

  // Count the slots held
  always_comb begin
    rsv_client_holds_o = '0;
    for (int unsigned a = 0; a < Agents; a++) begin
      rsv_client_holds_o += HoldsW'(hold[a]);
    end
  end

  assign rsv_client_set_o    = |set;
  assign rsv_client_expire_o = expire;
  assign rsv_client_gone_o   = gone;

  // Record the first request of each agent killed for want of a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if ((set | done | expire | gone) != '0) begin
      valid_q <= (valid_q & ~done & ~expire & ~gone) | set;
    end
  end

  // Keep the command of the request's latest broadcast, which may have changed since the kill
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < Agents; a++) begin
      if (set[a]) begin
        entry_q[a].src_tag <= client_rsv_src_tag_i;
        entry_q[a].line    <= client_rsv_line_i;
      end
      if (set[a] || seen[a]) begin
        entry_q[a].give <= client_rsv_cmd_i == CMD_WRITE_BACK;
      end
    end
  end

  // Record the entries of each agent broadcast since its reserved request last was
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < Agents; a++) begin
        since_q[a] <= '0;
      end
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        if (set[a] || seen[a] || gone[a]) begin
          since_q[a] <= '0;
        end else if (valid_q[a] && seen_ok && (seen_agent == AgentIdxW'(a))) begin
          since_q[a] <= since_q[a] | (Tags'(1) << client_rsv_seen_src_tag_i);
        end
      end
    end
  end

  // Count the cycles since the requester was last seen, and since the reservation was made up to
  // the hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned a = 0; a < Agents; a++) begin
        idle_q[a] <= '0;
        age_q[a]  <= '0;
      end
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        if (valid_q[a] || set[a]) begin
          idle_q[a] <= (set[a] || seen[a] || expire[a]) ? '0 : idle_q[a] + 1'b1;
        end
        if (set[a] || expire[a] || (valid_q[a] && !hold[a])) begin
          age_q[a] <= (set[a] || expire[a]) ? '0 : age_q[a] + 1'b1;
        end
      end
    end
  end

  // Leave the fields of the commit that no rule reads
  logic unused_commit;
  assign unused_commit = ^{client_rsv_commit_i.tid, client_rsv_commit_i.owner,
                           client_rsv_commit_i.shared};

endmodule
