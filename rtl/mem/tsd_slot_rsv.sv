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
  input logic                 client_rsv_want_i,

  // Commit of a reserved request's transaction
  input logic              client_rsv_done_i,
  input logic [AgentW-1:0] client_rsv_done_src_i,

  // The request's own reservation, and the slots held for all of them
  output logic                       rsv_client_match_o,
  output logic                       rsv_client_hold_o,
  output logic [$clog2(Agents+1)-1:0] rsv_client_holds_o,

  // Events for the bound checker and monitors
  output logic              rsv_client_set_o,
  output logic [Agents-1:0] rsv_client_expire_o
);

  localparam int unsigned AgentIdxW = $clog2(Agents);
  localparam int unsigned TimerW = $clog2(((IdleCycles > HoldCycles) ? IdleCycles : HoldCycles) + 1);
  localparam int unsigned HoldsW = $clog2(Agents + 1);
  localparam logic [TimerW-1:0] Limit = TimerW'(IdleCycles);
  localparam logic [TimerW-1:0] Hold = TimerW'(HoldCycles);

  typedef struct packed {
    logic [SrcTagW-1:0]   src_tag;
    logic [LineAddrW-1:0] line;
  } rsv_entry_t;

  logic        [   Agents-1:0] valid_q;
  rsv_entry_t                  entry_q  [Agents];
  logic        [   TimerW-1:0] idle_q   [Agents];
  logic        [   TimerW-1:0] age_q    [Agents];
  logic        [   Agents-1:0] hold;
  logic        [   Agents-1:0] set;
  logic        [   Agents-1:0] done;
  logic        [   Agents-1:0] seen;
  logic        [   Agents-1:0] expire;
  logic        [   Agents-1:0] gone;
  logic                        agent_ok;
  logic        [AgentIdxW-1:0] agent;

  assign agent_ok   = client_rsv_src_i < AgentW'(Agents);
  assign agent      = AgentIdxW'(client_rsv_src_i);

  // Match the request against its agent's reservation
  assign rsv_client_match_o = client_rsv_valid_i && agent_ok && valid_q[agent] &&
                              (entry_q[agent].src_tag == client_rsv_src_tag_i) &&
                              (entry_q[agent].line == client_rsv_line_i);
  assign rsv_client_hold_o  = rsv_client_match_o && hold[agent];

  // Decode the events of each agent
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      hold[a]   = valid_q[a] && (age_q[a] == Hold);
      set[a]    = client_rsv_want_i && agent_ok && (agent == AgentIdxW'(a)) && !valid_q[a];
      seen[a]   = rsv_client_match_o && (agent == AgentIdxW'(a));
      done[a]   = client_rsv_done_i && (client_rsv_done_src_i == AgentW'(a));
      expire[a] = valid_q[a] && (idle_q[a] == Limit);
    end
  end

  // Drop a reservation whose requester asks for another line from the same tag. Its request
  // has ended without a commit of its own, for example by completing from another agent's fill
  // of the line, and would otherwise hold a slot until the idle limit.
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      gone[a] = client_rsv_valid_i && agent_ok && (agent == AgentIdxW'(a)) && valid_q[a] &&
                (entry_q[a].src_tag == client_rsv_src_tag_i) &&
                (entry_q[a].line != client_rsv_line_i);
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
  assign rsv_client_expire_o = expire | gone;

  // Record the first request of each agent killed for want of a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if ((set | done | expire | gone) != '0) begin
      valid_q <= (valid_q & ~done & ~expire & ~gone) | set;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < Agents; a++) begin
      if (set[a]) begin
        entry_q[a].src_tag <= client_rsv_src_tag_i;
        entry_q[a].line    <= client_rsv_line_i;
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

endmodule
