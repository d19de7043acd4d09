// Slot reservation formal harness

module tsd_slot_rsv_formal
  import tsd_pkg::*;
#(
    parameter int unsigned Agents     = 2,
    parameter int unsigned TagsUsed   = 3,
    parameter int unsigned Slots      = 2,
    parameter int unsigned HoldCycles = 2,
    parameter int unsigned IdleCycles = 7,
    parameter bit          L2Use      = 1'b0,
    parameter bit          Live       = 1'b0,
    parameter bit          LeftOk     = 1'b0,
    parameter int unsigned RetryCycles = 1,
    parameter int unsigned TurnCycles  = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Broadcast of an L1, and whether it is of the reservation's kind
    input logic       bcast_valid_i,
    input logic [1:0] bcast_src_i,
    input logic [1:0] bcast_tag_i,
    input logic       bcast_line_i,
    input logic [1:0] bcast_cmd_i,
    input logic       bcast_kind_i,

    // L2 bank only: a command that needs no MSHR, and kills for other reasons before and after
    // the MSHR decision
    input logic bcast_needs_i,
    input logic bcast_block_i,
    input logic bcast_late_kill_i,

    // Kill of a commit by another agent
    input logic commit_other_kill_i,

    // Slots that free this cycle
    input logic [Slots-1:0] slot_free_i,

    // Request watched for the bounded wait
    input logic [1:0] watch_agent_i,
    input logic [1:0] watch_tag_i
);

  localparam int unsigned Tags = 1 << SrcTagW;
  localparam int unsigned HoldsW = $clog2(Agents + 1);
  localparam int unsigned CountW = 3;
  localparam int unsigned FreeW = $clog2(Slots + 1);
  localparam int unsigned TimerW = 5;
  localparam int unsigned Window = 4;
  localparam int unsigned CommitAt = L2Use ? 2 : Window;

  // A killed request comes back within Retry of its broadcast. A reservation lasts from its take
  // to its hold, one slot turnover, the requester's next broadcast and its commit. One left by a
  // request that ended without a commit lasts up to the second broadcast of another waiting
  // request of its L1. A recorded request waits for every reservation ahead of it, the one
  // current at its kill included.
  localparam int unsigned Retry = RetryCycles + Window;
  localparam int unsigned RsvLife = HoldCycles + 1 + TurnCycles + Retry + Window + 1;
  localparam int unsigned LeftLife = 2 * Retry + 1;
  localparam int unsigned EachLife = (RsvLife > LeftLife) ? RsvLife : LeftLife;
  localparam int unsigned WaitBound = TagsUsed * EachLife;

  typedef struct packed {
    logic                 valid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic                 kill;
    logic                 rsv;
    logic                 rsv_take;
  } window_t;

  logic first_q = 1'b1;
  logic check;

  // Client stimulus
  logic                 rsv_valid;
  logic [   AgentW-1:0] src;
  logic [  SrcTagW-1:0] src_tag;
  logic [LineAddrW-1:0] line;
  bus_cmd_e             cmd;
  logic                 want;
  logic                 take;
  logic                 ok;
  logic                 kill;
  logic                 done;
  bus_commit_t          commit;

  // Reservation outputs
  logic                 match;
  logic                 hold;
  logic                 wait_kill;
  logic [   HoldsW-1:0] holds;
  logic [   HoldsW-1:0] ahead;
  logic                 set_any;
  logic [   Agents-1:0] expire;
  logic [   Agents-1:0] gone;

  // Window from broadcast to commit, and the slots
  window_t [Window-1:0] window_q;
  logic    [ Slots-1:0] slot_busy_q;
  logic    [ Slots-1:0][TimerW-1:0] slot_age_q;
  logic    [ FreeW-1:0] free_count;
  logic    [ Slots-1:0] slot_pick;

  always_comb begin
    src     = AgentW'(bcast_src_i);
    src_tag = SrcTagW'(bcast_tag_i);
    line    = LineAddrW'(bcast_line_i);
    unique case (bcast_cmd_i)
      2'd0:    cmd = CMD_READ_SHARED;
      2'd1:    cmd = CMD_READ_UNIQUE;
      2'd2:    cmd = CMD_WRITE_BACK;
      default: cmd = CMD_CLEAN_SHARED;
    endcase
  end

  assign rsv_valid = bcast_valid_i && bcast_kind_i;

  // Count the free slots and pick the first
  always_comb begin
    free_count = '0;
    slot_pick  = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      free_count += FreeW'(!slot_busy_q[s]);
    end
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_pick = '0;
        slot_pick[s] = 1'b1;
      end
    end
  end

  // Decide as the client does: the memory port wants a slot for every request of the kind, an
  // L2 bank only for one that needs an MSHR, and the bank can kill for other reasons
  assign ok   = !wait_kill && (hold ? (free_count > FreeW'(ahead)) : (free_count > FreeW'(holds)));
  assign want = rsv_valid && (!L2Use || bcast_needs_i) && !ok;
  assign take = rsv_valid && (!L2Use || bcast_needs_i) && ok && !(L2Use && bcast_block_i);
  assign kill = want || wait_kill || (L2Use && (bcast_block_i || bcast_late_kill_i));

  // Commit every broadcast four cycles later, killed by its own answer or by another agent. An
  // L2 bank decides two cycles after the broadcast, so its commits come two cycles after.
  always_comb begin
    commit         = '0;
    commit.valid   = window_q[CommitAt-1].valid;
    commit.killed  = window_q[CommitAt-1].kill || commit_other_kill_i;
    commit.src     = window_q[CommitAt-1].src;
    commit.src_tag = window_q[CommitAt-1].src_tag;
    commit.cmd     = window_q[CommitAt-1].cmd;
    commit.line    = window_q[CommitAt-1].line;
  end

  assign done = window_q[CommitAt-1].valid && window_q[CommitAt-1].rsv && !commit.killed;

  tsd_slot_rsv #(
      .Agents    (Agents),
      .HoldCycles(HoldCycles),
      .IdleCycles(IdleCycles)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .client_rsv_valid_i       (rsv_valid),
      .client_rsv_src_i         (src),
      .client_rsv_src_tag_i     (src_tag),
      .client_rsv_line_i        (line),
      .client_rsv_cmd_i         (cmd),
      .client_rsv_want_i        (want),
      .client_rsv_take_i        (take),
      .client_rsv_seen_i        (bcast_valid_i),
      .client_rsv_seen_src_i    (src),
      .client_rsv_seen_src_tag_i(src_tag),
      .client_rsv_done_i        (done),
      .client_rsv_commit_i      (commit),
      .rsv_client_match_o       (match),
      .rsv_client_hold_o        (hold),
      .rsv_client_wait_o        (wait_kill),
      .rsv_client_holds_o       (holds),
      .rsv_client_ahead_o       (ahead),
      .rsv_client_set_o         (set_any),
      .rsv_client_expire_o      (expire),
      .rsv_client_gone_o        (gone)
  );

  // Start from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  assign check = rst_ni;

  // ---------------------------------------------------------------------------------------------
  // Environment

  // Track the window and the slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q    <= '0;
      slot_busy_q <= '0;
      slot_age_q  <= '0;
    end else begin
      window_q[0].valid     <= bcast_valid_i;
      window_q[0].src       <= src;
      window_q[0].src_tag   <= src_tag;
      window_q[0].cmd       <= cmd;
      window_q[0].line      <= line;
      window_q[0].kill      <= kill;
      window_q[0].rsv       <= match && !kill;
      window_q[0].rsv_take  <= match && take;
      for (int w = 1; w < Window; w++) begin
        window_q[w] <= window_q[w-1];
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_busy_q[s] && slot_free_i[s]) begin
          slot_busy_q[s] <= 1'b0;
        end else if (take && slot_pick[s]) begin
          slot_busy_q[s] <= 1'b1;
        end
        slot_age_q[s] <= slot_busy_q[s] ? slot_age_q[s] + 1'b1 : '0;
      end
    end
  end

  // Broadcast requests of the modelled L1s only, each at most once in its window and never to a
  // line in the window, as the fabric orders them, and free a slot only while it is busy
  always_comb begin
    assume (bcast_src_i < 2'(Agents));
    assume (bcast_tag_i < 2'(TagsUsed));
    if (!rst_ni) begin
      assume (!bcast_valid_i);
    end
    for (int w = 0; w < Window; w++) begin
      if (bcast_valid_i && window_q[w].valid) begin
        assume (!((window_q[w].src == src) && (window_q[w].src_tag == src_tag)));
        if (!Live) begin
          assume (window_q[w].line != line);
        end
      end
    end
    for (int unsigned s = 0; s < Slots; s++) begin
      if (slot_free_i[s]) begin
        assume (slot_busy_q[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Kill order within an L1

  logic [Agents-1:0][TagsUsed-1:0]                   wait_q;
  logic [Agents-1:0][TagsUsed-1:0][TagsUsed-1:0]     elder_q;
  logic [Agents-1:0][TagsUsed-1:0][CountW-1:0]       passed_q;
  logic [Agents-1:0][TagsUsed-1:0][CountW-1:0]       limit_q;
  logic [Agents-1:0]                                 made_q;
  logic [Agents-1:0][SrcTagW-1:0]                    made_tag_q;
  logic [Agents-1:0]                                 taker_valid;
  logic [Agents-1:0][SrcTagW-1:0]                    taker;
  logic                                              start;
  logic [Agents-1:0]                                 ends;
  logic [CountW-1:0]                                 elder_count;

  // Find the request that takes each agent's reservation this cycle
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      ends[a]        = u_dut.done[a] || expire[a] || gone[a];
      taker_valid[a] = u_dut.take[a];
      taker[a]       = u_dut.set[a] ? src_tag : u_dut.head_q[a].src_tag;
    end
  end

  // Start the wait of a request at its first kill for want of a slot while its L1's
  // reservation belongs to another request
  assign start = want && !u_dut.set[src[0+:$clog2(Agents)]] &&
                 !(made_q[src[0+:$clog2(Agents)]] && !ends[src[0+:$clog2(Agents)]] &&
                   (made_tag_q[src[0+:$clog2(Agents)]] == src_tag)) &&
                 !wait_q[src[0+:$clog2(Agents)]][src_tag];

  always_comb begin
    elder_count = '0;
    for (int unsigned u = 0; u < TagsUsed; u++) begin
      elder_count += CountW'(wait_q[src[0+:$clog2(Agents)]][u]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= '0;
      elder_q    <= '0;
      passed_q   <= '0;
      limit_q    <= '0;
      made_q     <= '0;
      made_tag_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        // Follow the reservation of the agent
        if (u_dut.take[a]) begin
          made_q[a]     <= 1'b1;
          made_tag_q[a] <= taker[a];
        end else if (u_dut.done[a] || expire[a] || gone[a]) begin
          made_q[a] <= 1'b0;
        end

        for (int unsigned t = 0; t < TagsUsed; t++) begin
          // Count a take by another request of the L1 against every waiting one
          if (u_dut.take[a] && (taker[a] != SrcTagW'(t)) && wait_q[a][t]) begin
            passed_q[a][t] <= passed_q[a][t] + 1'b1;
          end

          // End the wait at the take, at an unkilled commit, and when the entry is broadcast on
          // other business
          if (u_dut.take[a] && (taker[a] == SrcTagW'(t))) begin
            wait_q[a][t] <= 1'b0;
          end
          if (commit.valid && !commit.killed && (commit.src == AgentW'(a)) &&
              (commit.src_tag == SrcTagW'(t))) begin
            wait_q[a][t] <= 1'b0;
          end
          if (bcast_valid_i && !bcast_kind_i && (src == AgentW'(a)) &&
              (src_tag == SrcTagW'(t))) begin
            wait_q[a][t] <= 1'b0;
          end

          // Record a new wait behind every waiting request
          if (start && (src == AgentW'(a))) begin
            elder_q[a][t][src_tag[0+:$clog2(TagsUsed)]] <= 1'b0;
          end
          if (start && (src == AgentW'(a)) && (src_tag == SrcTagW'(t))) begin
            wait_q[a][t]   <= 1'b1;
            elder_q[a][t]  <= wait_q[a];
            passed_q[a][t] <= '0;
            limit_q[a][t]  <= elder_count;
          end
        end
      end
    end
  end

  logic [CountW-1:0] elders_now [Agents][TagsUsed];

  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      for (int unsigned t = 0; t < TagsUsed; t++) begin
        elders_now[a][t] = '0;
        for (int unsigned u = 0; u < TagsUsed; u++) begin
          elders_now[a][t] += CountW'(wait_q[a][u] && elder_q[a][t][u]);
        end
      end
    end
  end

  // Hand the reservation only to a waiting request with no older waiting one, take a new one
  // only with none waiting, and pass each waiting request at most once per older one
  always_comb begin
    if (check) begin
      for (int unsigned a = 0; a < Agents; a++) begin
        if (u_dut.hand[a]) begin
          assert (u_dut.head_q[a].src_tag < SrcTagW'(TagsUsed));
          assert (wait_q[a][u_dut.head_q[a].src_tag]);
          for (int unsigned u = 0; u < TagsUsed; u++) begin
            assert (!(wait_q[a][u] && elder_q[a][u_dut.head_q[a].src_tag][u]));
          end
        end
        if (u_dut.set[a]) begin
          for (int unsigned u = 0; u < TagsUsed; u++) begin
            assert (!wait_q[a][u] || (SrcTagW'(u) == src_tag) ||
                    (wait_q[a][src_tag] && !elder_q[a][src_tag][u]));
          end
        end
        for (int unsigned t = 0; t < TagsUsed; t++) begin
          assert (!wait_q[a][t] ||
                  ((CountW + 1)'(passed_q[a][t]) + (CountW + 1)'(elders_now[a][t]) <=
                   (CountW + 1)'(limit_q[a][t])));
          assert (!wait_q[a][t] || (limit_q[a][t] < CountW'(TagsUsed)));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hold order across L1s

  logic [Agents-1:0][TimerW-1:0] age_q;
  logic [Agents-1:0]             held;
  logic [Agents-1:0]             held_q;
  logic [Agents-1:0]             rise;
  logic [Agents-1:0][Agents-1:0] first_held_q;
  logic [Agents-1:0]             using_q;
  logic [Agents-1:0][HoldsW-1:0] rise_count_q;
  logic [Agents-1:0][HoldsW-1:0] older_need;
  logic [Agents-1:0][HoldsW-1:0] rise_need;
  logic [Agents-1:0][HoldsW-1:0] rise_count;
  logic [Agents-1:0][Agents-1:0] first_held;
  logic [$clog2(Agents)-1:0]     agent;

  assign agent = src[0+:$clog2(Agents)];

  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      held[a] = u_dut.valid_q[a] && (age_q[a] == TimerW'(HoldCycles));
      rise[a] = held[a] && !held_q[a];
    end
  end

  // Order each hold behind the holds before it, a tie by agent, and a new hold behind every
  // other, and count the older ones whose requesters still need a slot
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      older_need[a] = '0;
      rise_need[a]  = '0;
      for (int unsigned b = 0; b < Agents; b++) begin
        first_held[a][b] = rise[a] ? (held[b] && (!rise[b] || (b < a))) :
                                     (first_held_q[a][b] && !rise[b]);
        older_need[a] += HoldsW'(first_held[a][b] && held[b] && !using_q[b]);
        rise_need[a]  += HoldsW'(first_held[a][b] && held[b]);
      end
      rise_count[a] = rise[a] ? rise_need[a] : rise_count_q[a];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q        <= '0;
      held_q       <= '0;
      first_held_q <= '0;
      using_q      <= '0;
      rise_count_q <= '0;
    end else begin
      held_q <= held;
      for (int unsigned a = 0; a < Agents; a++) begin
        // Time the hold from the take
        if (u_dut.take[a]) begin
          age_q[a] <= '0;
        end else if (u_dut.valid_q[a] && (age_q[a] != TimerW'(HoldCycles))) begin
          age_q[a] <= age_q[a] + 1'b1;
        end

        first_held_q[a] <= first_held[a];
        rise_count_q[a] <= rise_count[a];

        // Mark a reserved requester that took a slot, up to its commit
        if (u_dut.take[a] || ends[a] || !u_dut.valid_q[a]) begin
          using_q[a] <= 1'b0;
        end else if (match && take && (agent == a)) begin
          using_q[a] <= 1'b1;
        end else if (window_q[CommitAt-1].valid && window_q[CommitAt-1].rsv_take &&
                     (window_q[CommitAt-1].src == AgentW'(a)) &&
                     (window_q[CommitAt-1].src_tag == made_tag_q[a]) && commit.killed) begin
          using_q[a] <= 1'b0;
        end
      end
    end
  end

  // Kill a held requester only while no more slots are free than older held reservations need,
  // and take a slot for anyone else but an older held requester only while enough stay free
  always_comb begin
    if (check) begin
      if (hold && want) begin
        assert (free_count <= FreeW'(older_need[agent]));
      end
      for (int unsigned a = 0; a < Agents; a++) begin
        if (held[a] && !using_q[a] && take &&
            !(hold && ((agent == a) || first_held[a][agent]))) begin
          assert (free_count > FreeW'(older_need[a]) + 1'b1);
        end
        if (held[a]) begin
          assert (older_need[a] <= rise_count[a]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Invariants for the induction

  logic [HoldsW-1:0] first_count [Agents];
  logic [Agents-1:0] in_flight;

  // Find the reserved requesters with a slot taken and their commit still to come
  always_comb begin
    in_flight = '0;
    for (int unsigned a = 0; a < Agents; a++) begin
      for (int w = 0; w < CommitAt; w++) begin
        if (window_q[w].valid && window_q[w].rsv_take && (window_q[w].src == AgentW'(a)) &&
            (window_q[w].src_tag == u_dut.entry_q[a].src_tag)) begin
          in_flight[a] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      first_count[a] = '0;
      for (int unsigned b = 0; b < Agents; b++) begin
        first_count[a] += HoldsW'(first_held[a][b] && held[b]);
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int v = 0; v < Window; v++) begin
        for (int w = v + 1; w < Window; w++) begin
          if (window_q[v].valid && window_q[w].valid) begin
            assert (Live || (window_q[v].line != window_q[w].line));
            assert (!((window_q[v].src == window_q[w].src) &&
                      (window_q[v].src_tag == window_q[w].src_tag)));
          end
        end
      end
      for (int unsigned a = 0; a < Agents; a++) begin
        assert (!held[a] || (first_count[a] <= rise_count[a]));
        assert (!held[a] || (rise_count[a] < HoldsW'(Agents)));
        assert (!first_held_q[a][a]);
        assert (made_q[a] == u_dut.valid_q[a]);
        assert (!made_q[a] || (made_tag_q[a] == u_dut.entry_q[a].src_tag));
        assert (!made_q[a] || (made_tag_q[a] < SrcTagW'(TagsUsed)));
        assert (!made_q[a] || !u_dut.entry_q[a].give || u_dut.entry_q[a].known);
        assert (!made_q[a] || !u_dut.entry_q[a].known || (u_dut.entry_q[a].line < LineAddrW'(2)));
        assert (!u_dut.valid_q[a] || (age_q[a] == TimerW'(u_dut.age_q[a])));
        assert (age_q[a] <= TimerW'(HoldCycles));
        assert (u_dut.idle_q[a] <= IdleCycles);
        assert (held[a] == u_dut.hold[a]);
        assert (using_q[a] == (u_dut.using_q[a] && u_dut.valid_q[a]));
        assert (!using_q[a] || in_flight[a]);
        assert (u_dut.head_q[a].valid == (u_dut.queued_q[a] != '0));
        assert (!u_dut.head_q[a].valid || u_dut.queued_q[a][u_dut.head_q[a].src_tag]);
        assert (!u_dut.head_q[a].valid ||
                ((u_dut.older_q[a][u_dut.head_q[a].src_tag] & u_dut.queued_q[a]) == '0));
        for (int unsigned t = 0; t < Tags; t++) begin
          if (t >= TagsUsed) begin
            assert (!u_dut.queued_q[a][t]);
            assert (!u_dut.flying_q[a][t]);
          end else begin
            assert (wait_q[a][t] == u_dut.queued_q[a][t]);
            for (int unsigned u = 0; u < TagsUsed; u++) begin
              if (wait_q[a][t] && wait_q[a][u]) begin
                assert (elder_q[a][t][u] == u_dut.older_q[a][t][u]);
                assert ((t == u) || (elder_q[a][t][u] != elder_q[a][u][t]));
              end
            end
            assert (!(wait_q[a][t] && elder_q[a][t][t]));
          end
        end
        for (int unsigned b = 0; b < Agents; b++) begin
          if (held[a] && held[b]) begin
            assert (first_held[a][b] == u_dut.before_q[a][b]);
            assert ((a == b) || (first_held[a][b] != first_held[b][a]));
            for (int unsigned c = 0; c < Agents; c++) begin
              if (held[c] && first_held[a][b] && first_held[b][c]) begin
                assert (first_held[a][c]);
              end
            end
          end
          if (held[a] && u_dut.valid_q[b] && !held[b]) begin
            assert (!u_dut.before_q[a][b]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reachability

  logic [Agents-1:0] first_take;
  logic [Agents-1:0] second_take;
  logic [Agents-1:0] left_record;
  logic [Agents-1:0] late_return;
  logic [Agents-1:0][TagsUsed-1:0] elder_done_q;

  // Note a waiting request whose elder left the record by its own commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elder_done_q <= '0;
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        for (int unsigned t = 0; t < TagsUsed; t++) begin
          if (start && (src == AgentW'(a)) && (src_tag == SrcTagW'(t))) begin
            elder_done_q[a][t] <= 1'b0;
          end else if (commit.valid && !commit.killed && (commit.src == AgentW'(a)) &&
                       (commit.src_tag < SrcTagW'(TagsUsed)) && wait_q[a][t] &&
                       wait_q[a][commit.src_tag] && elder_q[a][t][commit.src_tag]) begin
            elder_done_q[a][t] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      first_take[a]  = u_dut.take[a] && (taker[a] < SrcTagW'(TagsUsed)) &&
                       wait_q[a][taker[a]] && (passed_q[a][taker[a]] == '0) &&
                       (limit_q[a][taker[a]] == '0);
      second_take[a] = u_dut.hand[a] && (taker[a] < SrcTagW'(TagsUsed)) &&
                       (passed_q[a][taker[a]] == '0) && (limit_q[a][taker[a]] != '0) &&
                       elder_done_q[a][taker[a]];
      left_record[a] = u_dut.drop[a] || u_dut.ended[a];
      late_return[a]       = u_dut.seen[a] && (u_dut.idle_q[a] == IdleCycles) && u_dut.head_q[a].valid;
    end
  end

  // Reach a take by a request that nothing passed, a hand-on to the second oldest after the
  // oldest committed without it, a record and a reservation ended without a commit, a hold
  // that waits for an older one, and a requester back in the last idle cycle with a request
  // recorded
  always_comb begin
    if (check && !Live) begin
      cover (first_take != '0);
      cover (second_take != '0);
      cover (left_record != '0);
      cover (u_dut.ended != '0);
      cover (hold && want && (free_count != '0));
      cover (late_return != '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bounded wait

  logic [Agents-1:0][TagsUsed-1:0][TimerW-1:0] quiet_q;
  logic [Agents-1:0][TagsUsed-1:0]             live;
  logic [1:0]                                  watch_agent_q;
  logic [1:0]                                  watch_tag_q;
  logic [TimerW+1:0]                           watch_wait_q;
  logic                                        watching;

  // Keep the requests that wait or hold a reservation coming back. With LeftOk every one but the
  // watched request may end without a commit at any time and never come back.
  always_comb begin
    for (int unsigned a = 0; a < Agents; a++) begin
      for (int unsigned t = 0; t < TagsUsed; t++) begin
        live[a][t] = (wait_q[a][t] || (made_q[a] && (made_tag_q[a] == SrcTagW'(t)))) &&
                     (!LeftOk || ((watch_agent_q == 2'(a)) && (watch_tag_q == 2'(t))));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q       <= '0;
      watch_wait_q  <= '0;
    end else begin
      for (int unsigned a = 0; a < Agents; a++) begin
        for (int unsigned t = 0; t < TagsUsed; t++) begin
          if (bcast_valid_i && (src == AgentW'(a)) && (src_tag == SrcTagW'(t))) begin
            quiet_q[a][t] <= '0;
          end else if (live[a][t] && (quiet_q[a][t] != '1)) begin
            quiet_q[a][t] <= quiet_q[a][t] + 1'b1;
          end else if (!live[a][t]) begin
            quiet_q[a][t] <= '0;
          end
        end
      end
      watch_wait_q <= watching ? watch_wait_q + 1'b1 : '0;
    end
  end

  // Choose the watched request freely at reset
  always_ff @(posedge clk_i) begin
    if (first_q) begin
      watch_agent_q <= watch_agent_i;
      watch_tag_q   <= watch_tag_i;
    end
  end

  assign watching = wait_q[watch_agent_q[0+:$clog2(Agents)]][watch_tag_q[0+:$clog2(TagsUsed)]];

  // Retry every live request within its bound, on the reservation's kind and with reads only, let
  // no other agent kill a commit, and free every slot within its turnover
  always_comb begin
    if (Live) begin
      assume (!commit_other_kill_i);
      assume (watch_agent_i < 2'(Agents) && watch_tag_i < 2'(TagsUsed));
      if (!first_q) begin
        assume (watch_agent_i == watch_agent_q && watch_tag_i == watch_tag_q);
      end
      if (bcast_valid_i) begin
        assume (bcast_kind_i);
        assume (bcast_cmd_i < 2'd2);
      end
      for (int unsigned a = 0; a < Agents; a++) begin
        for (int unsigned t = 0; t < TagsUsed; t++) begin
          if (live[a][t] && (quiet_q[a][t] >= TimerW'(Retry - 1))) begin
            assume (bcast_valid_i && (src == AgentW'(a)) && (src_tag == SrcTagW'(t)));
          end
        end
      end
      for (int unsigned s = 0; s < Slots; s++) begin
        if (slot_busy_q[s] && (slot_age_q[s] >= TimerW'(TurnCycles - 1))) begin
          assume (slot_free_i[s]);
        end
      end
    end
  end

  // Hand a recorded request the reservation within the reservations ahead of it
  always_comb begin
    if (check && Live) begin
      assert (watch_wait_q <= (TimerW + 2)'(WaitBound));
    end
  end

  always_comb begin
    if (check && Live) begin
      cover (watching && (watch_wait_q == (TimerW + 2)'(Retry + Window + 1)));
      cover (watching && u_dut.hand[watch_agent_q[0+:$clog2(Agents)]] &&
             (u_dut.head_q[watch_agent_q[0+:$clog2(Agents)]].src_tag == SrcTagW'(watch_tag_q)));
    end
  end

endmodule
