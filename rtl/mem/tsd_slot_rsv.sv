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
  input logic                 client_rsv_take_i,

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
  output logic                       rsv_client_wait_o,
  output logic [$clog2(Agents+1)-1:0] rsv_client_holds_o,
  output logic [$clog2(Agents+1)-1:0] rsv_client_ahead_o,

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
    logic                 known;
    logic                 give;
  } rsv_entry_t;

  typedef struct packed {
    logic               valid;
    logic [SrcTagW-1:0] src_tag;
  } rsv_head_t;

  logic        [   Agents-1:0] valid_q;
  rsv_entry_t                  entry_q  [Agents];
  logic        [     Tags-1:0] since_q  [Agents];
  logic        [   Agents-1:0][Tags-1:0] queued_q;
  logic        [   Agents-1:0][Tags-1:0] queued_d;
  logic        [   Agents-1:0][Tags-1:0] flying_q;
  logic        [   Agents-1:0][Tags-1:0] flying_d;
  logic        [   Agents-1:0][Tags-1:0][Tags-1:0] older_q;
  logic        [   Agents-1:0][Tags-1:0][Tags-1:0] older_d;
  rsv_head_t   [   Agents-1:0] head_q;
  rsv_head_t   [   Agents-1:0] head_d;
  logic        [   Agents-1:0] hand;
  logic        [   Agents-1:0] take;
  logic        [   Agents-1:0] queue;
  logic        [   Agents-1:0] drop;
  logic        [   Agents-1:0] recorded;
  logic        [   Agents-1:0] fly;
  logic        [   Agents-1:0] hand_open;
  logic        [   Agents-1:0] head_seen;
  logic        [   Agents-1:0] asking;
  logic        [   Agents-1:0] set_open;
  logic        [   Agents-1:0] queue_open;
  logic        [ 1:0][Agents-1:0] set_case;
  logic        [ 1:0][Agents-1:0] hand_case;
  logic        [ 1:0][Agents-1:0] queue_case;
  logic        [ 1:0][Agents-1:0] fly_case;
  logic        [ 1:0][Agents-1:0][Tags-1:0] queued_case;
  logic        [ 1:0][Agents-1:0] fresh_case;
  rsv_head_t   [ 1:0][Agents-1:0] head_case;
  logic        [   Agents-1:0] finish;
  logic        [   Agents-1:0] land;
  logic        [     Tags-1:0] tag_onehot;
  logic        [     Tags-1:0] seen_onehot;
  logic        [     Tags-1:0] commit_onehot;
  logic        [   TimerW-1:0] idle_q   [Agents];
  logic        [   TimerW-1:0] age_q    [Agents];
  logic        [   Agents-1:0] hold;
  logic        [   Agents-1:0][Agents-1:0] before_q;
  logic        [   Agents-1:0][Agents-1:0] before_d;
  logic        [   Agents-1:0] using_q;
  logic        [   Agents-1:0] using_d;
  logic        [   Agents-1:0] killed;
  logic        [   HoldsW-1:0] ahead     [Agents];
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

  assign tag_onehot  = Tags'(1) << client_rsv_src_tag_i;
  assign seen_onehot = Tags'(1) << client_rsv_seen_src_tag_i;
  assign commit_onehot = Tags'(1) << client_rsv_commit_i.src_tag;

  // Match the request against its agent's reservation. A reservation handed on learns its line
  // from its requester's next broadcast.
  assign tag_same  = entry_q[agent].src_tag == client_rsv_src_tag_i;
  assign line_same = (entry_q[agent].line == client_rsv_line_i) || !entry_q[agent].known;
  assign rsv_client_match_o = client_rsv_valid_i && agent_ok && valid_q[agent] && tag_same &&
                              line_same;
  assign commit_ok = client_rsv_commit_i.valid && !client_rsv_commit_i.killed;
  assign rsv_client_hold_o  = rsv_client_match_o && hold[agent];

  // Kill a request of an L1 that has an older killed request waiting for the reservation, even
  // with a slot free, so that the reservation passes to the oldest
  assign rsv_client_wait_o = client_rsv_valid_i && agent_ok && head_q[agent].valid &&
                             (head_q[agent].src_tag != client_rsv_src_tag_i) &&
                             !rsv_client_match_o;

  // Decode the events of each agent
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      hold[a]   = valid_q[a] && (age_q[a] == Hold);
      seen[a]   = rsv_client_match_o && (agent == AgentIdxW'(a));
      done[a]   = client_rsv_done_i && (client_rsv_commit_i.src == AgentW'(a)) &&
                  entry_q[a].known && (client_rsv_commit_i.src_tag == entry_q[a].src_tag) &&
                  (client_rsv_commit_i.line == entry_q[a].line);

      // Keep the reservation of a requester that comes back in the cycle it would expire. A
      // hand-on in that cycle would write the returning request's tag over the head's.
      expire[a] = valid_q[a] && (idle_q[a] == Limit) && !seen[a];

      // An L1 has one request per line, and a requester tag names one entry. A request of the
      // agent that shares only one of the two shows that the reserved request has finished.
      reused[a] = client_rsv_valid_i && agent_ok && (agent == AgentIdxW'(a)) && valid_q[a] &&
                  entry_q[a].known && (tag_same != line_same);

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
      asking[a]   = agent_ok && (agent == AgentIdxW'(a));
      set_open[a] = asking[a] && (!valid_q[a] || reused[a] || ended[a]) &&
                    (!head_q[a].valid || (head_q[a].src_tag == client_rsv_src_tag_i));

      // Drop a recorded request whose entry is broadcast on other business, and keep the place
      // of one that took a slot without the reservation until its commit. Another agent can kill
      // it there, and its retry must not fall behind the later kills of its L1.
      recorded[a] = seen_ok && (seen_agent == AgentIdxW'(a)) &&
                    queued_q[a][client_rsv_seen_src_tag_i];
      drop[a]     = recorded[a] && !client_rsv_valid_i;

      // Drop a recorded request at its commit, and let it wait again when it is killed there
      finish[a] = client_rsv_commit_i.valid && !client_rsv_commit_i.killed &&
                  (client_rsv_commit_i.src == AgentW'(a)) &&
                  queued_q[a][client_rsv_commit_i.src_tag];
      land[a]   = client_rsv_commit_i.valid && client_rsv_commit_i.killed &&
                  (client_rsv_commit_i.src == AgentW'(a));

      // Hand a free reservation on to the oldest recorded request, once it waits
      hand_open[a] = head_q[a].valid && !flying_q[a][head_q[a].src_tag] &&
                     (!valid_q[a] || done[a] || expire[a] || gone[a]);
      head_seen[a] = client_rsv_seen_src_tag_i == head_q[a].src_tag;

      // Record every other request of the agent killed for want of a slot, and the reserved
      // one when its reservation ends in the same cycle
      queue_open[a] = asking[a] && !set_open[a] &&
                      !(seen[a] && !done[a] && !expire[a] && !gone[a]);
    end
  end

  // Work out the events and the recorded requests of each agent once for each value of the kill
  // for want of a slot, and pick one set by the kill at the end. The kill is the latest input, and
  // this keeps the search for the oldest request off its path.
  always_comb begin
    logic [Tags-1:0] others;
    for (int unsigned w = 0; w < 2; w++) begin
      for (int unsigned a = 0; a < Agents; a++) begin
        set_case[w][a]   = (w == 1) && set_open[a];
        queue_case[w][a] = (w == 1) && queue_open[a];
        fly_case[w][a]   = (w == 0) && recorded[a] && client_rsv_valid_i;
        hand_case[w][a]  = !set_case[w][a] && hand_open[a] &&
                           !((drop[a] || fly_case[w][a]) && head_seen[a]);

        // Update the recorded requests
        queued_case[w][a] = queued_q[a];
        if (drop[a]) begin
          queued_case[w][a] = queued_case[w][a] & ~seen_onehot;
        end
        if (finish[a]) begin
          queued_case[w][a] = queued_case[w][a] & ~commit_onehot;
        end
        if (queue_case[w][a]) begin
          queued_case[w][a] = queued_case[w][a] | tag_onehot;
        end
        if (set_case[w][a]) begin
          queued_case[w][a] = queued_case[w][a] & ~tag_onehot;
        end
        if (hand_case[w][a]) begin
          queued_case[w][a] = queued_case[w][a] & ~(Tags'(1) << head_q[a].src_tag);
        end

        // Find the oldest recorded request from the registered order. A request recorded now is
        // younger than every other, so it is the oldest only when it is alone.
        fresh_case[w][a] = queue_case[w][a] && !queued_q[a][client_rsv_src_tag_i];
        others = queued_case[w][a] & ~(fresh_case[w][a] ? tag_onehot : '0);
        head_case[w][a] = '0;
        for (int unsigned t = 0; t < Tags; t++) begin
          if (queued_case[w][a][t] && ((fresh_case[w][a] && tag_onehot[t]) ? (others == '0) :
                                       ((older_q[a][t] & others) == '0))) begin
            head_case[w][a].valid   = 1'b1;
            head_case[w][a].src_tag = SrcTagW'(t);
          end
        end
      end
    end
  end

  // Pick the events and the next order by the kill
  always_comb begin
    set      = set_case[client_rsv_want_i];
    queue    = queue_case[client_rsv_want_i];
    fly      = fly_case[client_rsv_want_i];
    hand     = hand_case[client_rsv_want_i];
    take     = set | hand;
    queued_d = queued_case[client_rsv_want_i];
    head_d   = head_case[client_rsv_want_i];
  end

  // Mark the requests recorded before a new one as older than it, and it as older than none
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      for (int unsigned t = 0; t < Tags; t++) begin
        older_d[a][t] = older_q[a][t];
        if (queue[a] && !queued_q[a][client_rsv_src_tag_i]) begin
          older_d[a][t] = tag_onehot[t] ? queued_q[a] : (older_q[a][t] & ~tag_onehot);
        end
      end
    end
  end

  // Mark the recorded requests that hold a slot on their way to the commit
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      flying_d[a] = flying_q[a];
      if (fly[a]) begin
        flying_d[a] = flying_d[a] | seen_onehot;
      end
      if (land[a]) begin
        flying_d[a] = flying_d[a] & ~commit_onehot;
      end
      flying_d[a] = flying_d[a] & queued_d[a];
    end
  end

  // Count the slots held
  always_comb begin
    rsv_client_holds_o = '0;
    for (int unsigned a = 0; a < Agents; a++) begin
      rsv_client_holds_o += HoldsW'(hold[a]);
    end
  end

  // Order the reservations of all agents by their take, which is also the order of their holds,
  // and a tie by agent
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      for (int unsigned b = 0; b < Agents; b++) begin
        if (take[a]) begin
          before_d[a][b] = (b < a) ? (valid_q[b] || take[b]) : (valid_q[b] && !take[b]);
        end else begin
          before_d[a][b] = before_q[a][b] && !take[b];
        end
      end
    end
  end

  // Mark a held reservation whose requester took a slot, up to its commit
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      killed[a]  = client_rsv_commit_i.valid && client_rsv_commit_i.killed &&
                   (client_rsv_commit_i.src == AgentW'(a)) &&
                   (client_rsv_commit_i.src_tag == entry_q[a].src_tag);
      using_d[a] = using_q[a];
      if (seen[a] && client_rsv_take_i) begin
        using_d[a] = 1'b1;
      end
      if (killed[a] || take[a] || done[a] || expire[a] || gone[a]) begin
        using_d[a] = 1'b0;
      end
    end
  end

  // Count the held reservations taken before each one that still need a slot. A held request
  // takes one of the last free slots only while more are free than these, so every held
  // reservation waits for at most one slot per older one.
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      ahead[a] = '0;
      for (int unsigned b = 0; b < Agents; b++) begin
        ahead[a] += HoldsW'(before_q[a][b] && hold[b] && !using_q[b]);
      end
    end
  end

  assign rsv_client_ahead_o = agent_ok ? ahead[agent] : '0;

  assign rsv_client_set_o    = |set;
  assign rsv_client_expire_o = expire;
  assign rsv_client_gone_o   = gone;

  // Record the order of the reservations and the slots their requesters took
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      before_q <= '0;
      using_q  <= '0;
    end else begin
      before_q <= before_d;
      using_q  <= using_d;
    end
  end

  // Record the first request of each agent killed for want of a slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if ((take | done | expire | gone) != '0) begin
      valid_q <= (valid_q & ~done & ~expire & ~gone) | take;
    end
  end

  // Record the kill order and the oldest waiting request of each agent
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      queued_q <= '0;
      flying_q <= '0;
    end else begin
      head_q   <= head_d;
      queued_q <= queued_d;
      flying_q <= flying_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        if (queue[a] && !queued_q[a][client_rsv_src_tag_i]) begin
          older_q[a] <= older_d[a];
        end
      end
    end
  end

  // Keep the command of the request's latest broadcast, which may have changed since the kill
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < Agents; a++) begin
      if (set[a] || seen[a]) begin
        entry_q[a].src_tag <= client_rsv_src_tag_i;
        entry_q[a].line    <= client_rsv_line_i;
        entry_q[a].known   <= 1'b1;
        entry_q[a].give    <= client_rsv_cmd_i == CMD_WRITE_BACK;
      end else if (hand[a]) begin
        entry_q[a].src_tag <= head_q[a].src_tag;
        entry_q[a].known   <= 1'b0;
        entry_q[a].give    <= 1'b0;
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
        if (take[a] || seen[a] || gone[a]) begin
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
        if (valid_q[a] || take[a]) begin
          idle_q[a] <= (take[a] || seen[a] || expire[a]) ? '0 : idle_q[a] + 1'b1;
        end
        if (take[a] || expire[a] || (valid_q[a] && !hold[a])) begin
          age_q[a] <= (take[a] || expire[a]) ? '0 : age_q[a] + 1'b1;
        end
      end
    end
  end

  // Leave the fields of the commit that no rule reads
  logic unused_commit;
  assign unused_commit = ^{client_rsv_commit_i.tid, client_rsv_commit_i.owner,
                           client_rsv_commit_i.shared,
                           client_rsv_commit_i.snarf, client_rsv_commit_i.victim_valid,
                           client_rsv_commit_i.victim_line};

endmodule
