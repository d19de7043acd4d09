// Address arbiter, stages A1 and A2

module tsd_bus_arbiter
  import tsd_pkg::*;
#(
  parameter  int unsigned NumCores      = 8,
  localparam int unsigned NumReq        = NumCores + 1,
  localparam int unsigned WindowCompare = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // Requests, the memory side last, and the memory side's next queued request
  input bus_req_t [NumReq-1:0] agent_arb_req_i,
  input bus_req_t              mem_arb_next_i,

  // Lines broadcast one and two cycles ago
  input logic [WindowCompare-1:0]                window_arb_valid_i,
  input logic [WindowCompare-1:0][LineAddrW-1:0] window_arb_line_i,

  // Transaction ID pool
  input  logic              ids_arb_avail_i,
  input  logic [TxnIdW-1:0] ids_arb_tid_i,
  output logic              arb_ids_alloc_o,

  // Killed transactions from the ordering point
  input logic              commit_arb_kill_i,
  input logic [NumReq-1:0] commit_arb_src_i,

  // Broadcast and grant, cycle T, with the request's clean-eviction notice for the window
  output bus_snoop_t                 arb_snoop_t_o,
  output logic       [NumReq-1:0]    arb_grant_t_o,
  output logic                       arb_victim_valid_t_o,
  output logic       [LineAddrW-1:0] arb_victim_line_t_o
);

  localparam int unsigned MemIdx = NumCores;

  typedef struct packed {
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic [SrcTagW-1:0]   src_tag;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } req_body_t;

  // A1 request copies and match matrix
  logic      [NumReq-1:0]             req_valid_a2_q;
  req_body_t [NumReq-1:0]             req_body_a2_q;
  logic      [NumReq-1:0]             window_hit_a2_q;
  logic      [NumReq-1:0][NumReq-1:0] pair_hit_a2_q;
  logic      [NumReq-1:0]             req_valid_a1;
  logic      [NumReq-1:0]             window_hit_a1;
  logic      [NumReq-1:0][NumReq-1:0] pair_hit_a1;
  bus_req_t  [NumReq-1:0]             req_a1;

  // Memory-side queue, its first two requests not yet granted
  bus_req_t                           mem_first_a1;
  bus_req_t                           mem_second_a1;
  logic                               mem_take_second_a1;

  // A2 selection
  logic      [NumReq-1:0]             blocked_a2;
  logic      [NumReq-1:0]             granted_t_mask;
  logic      [NumReq-1:0]             eligible_a2;
  logic      [NumReq-1:0]             aged_eligible_a2;
  logic      [NumReq-1:0]             oldest_a2;
  logic      [NumReq-1:0]             rr_pick_a2;
  logic                               back_inval_a2;
  logic      [NumReq-1:0]             winner_a2;
  logic                               winner_valid_a2;
  req_body_t                          winner_body_a2;
  logic      [AgentW-1:0]             winner_agent_a2;

  // Retry aging
  logic      [NumReq-1:0]             aged_q;
  logic      [NumReq-1:0]             aged_d;
  logic      [NumReq-1:0][NumReq-1:0] older_q;
  logic      [NumReq-1:0][NumReq-1:0] older_d;
  logic      [NumReq-1:0]             granted_a2;
  logic      [NumReq-1:0]             passed_a2;
  logic      [NumReq-1:0]             after_winner_a2;
  logic      [NumReq-1:0]             aged_stay;
  logic      [NumReq-1:0]             kill_now;
  logic      [NumReq-1:0]             newly_aged;

  // Broadcast register
  logic                               snoop_valid_t_q;
  logic      [TxnIdW-1:0]             snoop_tid_t_q;
  logic      [AgentW-1:0]             snoop_src_t_q;
  req_body_t                          snoop_body_t_q;
  logic      [NumReq-1:0]             grant_t_q;

  // Pick the memory-side request that A2 sees next
  // The memory side drops its head only in the cycle after it sees the grant, so while
  // grant_t_q is set its head has been granted and its next request is the first one waiting.
  always_comb begin
    mem_first_a1  = grant_t_q[MemIdx] ? mem_arb_next_i : agent_arb_req_i[MemIdx];
    mem_second_a1 = grant_t_q[MemIdx] ? '0 : mem_arb_next_i;
    mem_first_a1.valid  &= agent_arb_req_i[MemIdx].valid;
    mem_second_a1.valid &= agent_arb_req_i[MemIdx].valid;
  end

  assign mem_take_second_a1 = winner_valid_a2 & winner_a2[MemIdx];

  always_comb begin
    req_a1         = agent_arb_req_i;
    req_a1[MemIdx] = mem_take_second_a1 ? mem_second_a1 : mem_first_a1;
  end

  // Compare live requests with the window and the A2 candidates
  always_comb begin
    for (int unsigned r = 0; r < NumCores; r++) begin
      // Drop the copy of a request granted in this cycle, because the agent is still
      // holding it and only changes it from the next cycle on.
      req_valid_a1[r]  = agent_arb_req_i[r].valid & ~grant_t_q[r];
      window_hit_a1[r] = window_hit_of(agent_arb_req_i[r].line);
      for (int unsigned s = 0; s < NumReq; s++) begin
        pair_hit_a1[r][s] = (r != s) & (req_body_a2_q[s].line == agent_arb_req_i[r].line);
      end
    end

    // Compare both memory-side candidates and choose by the A2 outcome late. The second one
    // is taken only when A2 grants the memory side now, so its match with the memory side's own
    // A2 copy is the line being granted.
    req_valid_a1[MemIdx] = req_a1[MemIdx].valid;
    window_hit_a1[MemIdx] = mem_take_second_a1 ? window_hit_of(mem_second_a1.line)
                                               : window_hit_of(mem_first_a1.line);
    for (int unsigned s = 0; s < NumReq; s++) begin
      pair_hit_a1[MemIdx][s] = mem_take_second_a1
                             ? (req_body_a2_q[s].line == mem_second_a1.line)
                             : ((s != MemIdx) & (req_body_a2_q[s].line == mem_first_a1.line));
    end
  end

  function automatic logic window_hit_of(input logic [LineAddrW-1:0] line);
    logic hit;
    hit = snoop_valid_t_q & (snoop_body_t_q.line == line);
    for (int unsigned w = 0; w < WindowCompare; w++) begin
      hit |= window_arb_valid_i[w] & (window_arb_line_i[w] == line);
    end
    return hit;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_a2_q  <= '0;
      window_hit_a2_q <= '0;
      pair_hit_a2_q   <= '0;
    end else begin
      req_valid_a2_q  <= req_valid_a1;
      window_hit_a2_q <= window_hit_a1;
      pair_hit_a2_q   <= pair_hit_a1;
    end
  end

  for (genvar r = 0; r < NumReq; r++) begin : gen_copy
    always_ff @(posedge clk_i) begin
      if (req_a1[r].valid) begin
        req_body_a2_q[r].cmd     <= req_a1[r].cmd;
        req_body_a2_q[r].line    <= req_a1[r].line;
        req_body_a2_q[r].src_tag <= req_a1[r].src_tag;
        req_body_a2_q[r].victim_valid <= req_a1[r].victim_valid;
        req_body_a2_q[r].victim_line  <= req_a1[r].victim_line;
      end
    end
  end

  // Mask stale copies and lines that would share the window
  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      blocked_a2[r] = window_hit_a2_q[r] | (|(pair_hit_a2_q[r] & grant_t_q));
    end
  end

  // The memory side's copy is never the request granted last, so it may win again at once
  assign granted_t_mask = {1'b0, grant_t_q[NumCores-1:0]};
  assign eligible_a2 = req_valid_a2_q & ~blocked_a2 & ~granted_t_mask
                     & {NumReq{ids_arb_avail_i}};

  // Pick the oldest aged request
  assign aged_eligible_a2 = eligible_a2 & aged_q;

  always_comb begin
    for (int unsigned r = 0; r < NumReq; r++) begin
      logic older_waiting;
      older_waiting = 1'b0;
      for (int unsigned i = 0; i < NumReq; i++) begin
        older_waiting |= aged_eligible_a2[i] & older_q[i][r];
      end
      oldest_a2[r] = aged_eligible_a2[r] & ~older_waiting;
    end
  end

  tsd_bus_rr #(
    .Width(NumReq)
  ) u_rr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (eligible_a2),
    .advance_i(winner_valid_a2),
    .winner_i (winner_a2),
    .grant_o  (rr_pick_a2)
  );

  // Prefer a memory-side BackInvalidate, then aged requests oldest first, then round robin
  assign back_inval_a2 = eligible_a2[MemIdx] & (req_body_a2_q[MemIdx].cmd == CMD_BACK_INVALIDATE);

  always_comb begin
    if (back_inval_a2) begin
      winner_a2         = '0;
      winner_a2[MemIdx] = 1'b1;
    end else if (|aged_eligible_a2) begin
      winner_a2 = oldest_a2;
    end else begin
      winner_a2 = rr_pick_a2;
    end
  end

  assign winner_valid_a2 = |eligible_a2;

  always_comb begin
    winner_body_a2  = '0;
    winner_agent_a2 = '0;
    for (int unsigned r = 0; r < NumReq; r++) begin
      winner_body_a2 |= req_body_a2_q[r] & {$bits(req_body_t) {winner_a2[r]}};
      winner_agent_a2 |= AgentW'((r == MemIdx) ? MemAgent : r) & {AgentW{winner_a2[r]}};
    end
  end

  // Age a requester at its kill or whenever its request is passed over, blocked or not, behind
  // every requester already aged
  assign granted_a2 = winner_a2 & {NumReq{winner_valid_a2}};
  assign passed_a2  = req_valid_a2_q & ~granted_t_mask & ~granted_a2;
  assign kill_now   = commit_arb_src_i & {NumReq{commit_arb_kill_i}};
  assign aged_stay  = aged_q & ~granted_a2;
  assign newly_aged = (kill_now | passed_a2) & ~aged_stay;
  assign aged_d     = aged_stay | newly_aged;

  // Several requesters can age in one cycle. The winner, aged by a kill of an earlier
  // transaction, goes behind those passed over, so it cannot pass them twice. The others keep
  // the round-robin order that follows the winner, to avoid favouring low agent numbers.
  always_comb begin
    after_winner_a2 = '0;
    for (int unsigned i = 1; i < NumReq; i++) begin
      after_winner_a2[i] = after_winner_a2[i-1] | granted_a2[i-1];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NumReq; i++) begin
      for (int unsigned j = 0; j < NumReq; j++) begin
        if (newly_aged[j]) begin
          older_d[i][j] = aged_stay[i]
                        | (newly_aged[i] & ~granted_a2[i]
                           & (granted_a2[j] | (after_winner_a2[i] & ~after_winner_a2[j])
                              | ((after_winner_a2[i] == after_winner_a2[j]) & (i < j))));
        end else if (newly_aged[i]) begin
          older_d[i][j] = 1'b0;
        end else begin
          older_d[i][j] = older_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q  <= '0;
      older_q <= '0;
    end else begin
      aged_q  <= aged_d;
      older_q <= older_d;
    end
  end

  // Register the broadcast
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_t_q <= 1'b0;
      grant_t_q       <= '0;
    end else begin
      snoop_valid_t_q <= winner_valid_a2;
      grant_t_q       <= granted_a2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (winner_valid_a2) begin
      snoop_tid_t_q  <= ids_arb_tid_i;
      snoop_src_t_q  <= winner_agent_a2;
      snoop_body_t_q <= winner_body_a2;
    end
  end

  assign arb_ids_alloc_o = winner_valid_a2;
  assign arb_snoop_t_o = '{
      valid: snoop_valid_t_q,
      tid: snoop_tid_t_q,
      src: snoop_src_t_q,
      src_tag: snoop_body_t_q.src_tag,
      cmd: snoop_body_t_q.cmd,
      line: snoop_body_t_q.line
    };
  assign arb_grant_t_o = grant_t_q;
  assign arb_victim_valid_t_o = snoop_body_t_q.victim_valid;
  assign arb_victim_line_t_o  = snoop_body_t_q.victim_line;

endmodule
