// Bus fabric checker

module tsd_bus_fabric_chk
  import tsd_pkg::*;
#(
  parameter  int unsigned NumCores   = 8,
  localparam int unsigned NumReq     = NumCores + 1,
  localparam int unsigned RetryBase  = tsd_bus_fabric_bound_pkg::RetryBase,
  localparam int unsigned HeldBase   = tsd_bus_fabric_bound_pkg::HeldBase,
  localparam int unsigned WinnerCost = tsd_bus_fabric_bound_pkg::WinnerCost
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input bus_req_t    [NumCores-1:0] l1_bus_req_i,
  input logic        [NumCores-1:0] bus_l1_grant_o,
  input bus_sresp_t  [NumCores-1:0] l1_bus_sresp_i,
  input bus_beat_t   [NumCores-1:0] l1_bus_beat_i,
  input logic        [NumCores-1:0] bus_l1_beat_ready_o,
  input bus_req_t                   mem_bus_req_i,
  input bus_req_t                   mem_bus_next_i,
  input logic                       bus_mem_grant_o,
  input bus_sresp_t                 mem_bus_sresp_i,
  input bus_beat_t                  mem_bus_beat_i,
  input logic                       bus_mem_beat_ready_o,
  input bus_cmpl_t                  mem_bus_cmpl_i,
  input bus_snoop_t                 bus_snoop_o,
  input bus_commit_t                bus_commit_o,
  input bus_beat_t                  bus_beat_o,
  input bus_cmpl_t                  bus_cmpl_o,
  input logic        [  TxnIds-1:0] ids_free_i,
  input logic                       ids_next_valid_i,
  input logic        [  NumReq-1:0] arb_aged_i,
  input logic [NumReq-1:0][NumReq-1:0] arb_older_i,
  input logic                       order_kill_t3_i
);

  localparam int unsigned History = SnoopWindow - 1;
  localparam int unsigned CountW = 16;
  localparam int unsigned NumWriters = NumReq << SrcTagW;
  localparam int unsigned WriterW = $clog2(NumWriters);

  bus_req_t   [ NumReq-1:0] agent_req;
  bus_sresp_t [ NumReq-1:0] agent_sresp;
  bus_beat_t  [ NumReq-1:0] agent_beat;
  logic       [ NumReq-1:0] agent_grant;
  logic       [ NumReq-1:0] agent_ready;
  logic       [ NumReq-1:0] agent_taken;
  logic       [ NumReq-1:0] agent_owner;
  logic                     combined_kill;
  logic                     combined_shared;
  logic                     combined_owner;
  logic                     own_owner_counts;

  // Broadcasts of the last four cycles, index 0 the most recent
  bus_snoop_t [History-1:0] history_q;

  // Transaction ID states
  logic       [ TxnIds-1:0] id_busy_q;
  logic       [ TxnIds-1:0] id_data_q;
  logic                     commit_frees;
  logic                     commit_moves_data;
  logic                     beat_frees;
  logic                     first_taken_q;
  bus_cmpl_t                cmpl_prev_q;

  // Data transactions in progress, by ID until the last beat and by writer until the
  // memory-side acknowledgment
  logic                     commit_data;
  logic                     commit_writes;
  logic                     line_in_progress;
  logic [LineAddrW-1:0]     id_line_q   [TxnIds];
  logic [  NumWriters-1:0]  writer_busy_q;
  logic [LineAddrW-1:0]     writer_line_q[NumWriters];
  logic [ WriterW-1:0]      commit_writer;
  logic [ WriterW-1:0]      cmpl_writer;

  // Grant bounds, per requester
  logic       [ NumReq-1:0] agent_killed;
  logic                     mem_granted;
  logic       [ NumReq-1:0] held_run_q;
  logic       [ NumReq-1:0] held_fresh;
  bus_req_t   [ NumReq-1:0] req_prev_q;
  logic       [CountW-1:0]  held_count_q [NumReq];
  logic       [CountW-1:0]  held_credit_q[NumReq];
  logic       [CountW-1:0]  held_limit   [NumReq];
  logic       [ NumReq-1:0] retry_run_q;
  logic       [ NumReq-1:0] retry_holds;
  logic       [CountW-1:0]  retry_count_q [NumReq];
  logic       [CountW-1:0]  retry_credit_q[NumReq];

  assign agent_req   = {mem_bus_req_i, l1_bus_req_i};
  assign agent_sresp = {mem_bus_sresp_i, l1_bus_sresp_i};
  assign agent_beat  = {mem_bus_beat_i, l1_bus_beat_i};
  assign agent_grant = {bus_mem_grant_o, bus_l1_grant_o};
  assign agent_ready = {bus_mem_beat_ready_o, bus_l1_beat_ready_o};

  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      agent_taken[a] = agent_ready[a] & agent_beat[a].valid;
      agent_owner[a] = agent_sresp[a].valid & agent_sresp[a].owner;
    end
  end

  // Combine the responses as the ordering point must, the requester's owner counted only for
  // CleanShared and CleanInvalid
  assign own_owner_counts = (history_q[History-2].cmd == CMD_CLEAN_SHARED)
                          || (history_q[History-2].cmd == CMD_CLEAN_INVALID);

  always_comb begin
    combined_kill   = order_kill_t3_i;
    combined_shared = 1'b0;
    combined_owner  = 1'b0;
    for (int unsigned a = 0; a < NumReq; a++) begin
      combined_kill |= agent_sresp[a].valid & agent_sresp[a].kill;
      if (a != index_of(history_q[History-2].src)) begin
        combined_shared |= agent_sresp[a].valid & agent_sresp[a].shared;
        combined_owner |= agent_owner[a];
      end else if (own_owner_counts) begin
        combined_owner |= agent_owner[a];
      end
    end
  end

  function automatic int unsigned index_of(input logic [AgentW-1:0] agent);
    return (agent == AgentW'(MemAgent)) ? NumCores : int'(agent);
  endfunction

  // Track the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[History-2:0], bus_snoop_o};
    end
  end

  // Track ID states from the broadcasts
  always_comb begin
    commit_moves_data = 1'b0;
    unique case (bus_commit_o.cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_WRITE_BACK: commit_moves_data = 1'b1;
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE:
      commit_moves_data = bus_commit_o.owner;
      default: commit_moves_data = 1'b0;
    endcase
  end

  assign commit_frees = bus_commit_o.valid & (bus_commit_o.killed | ~commit_moves_data);
  assign beat_frees   = bus_beat_o.valid & bus_beat_o.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      id_data_q <= '0;
    end else begin
      if (bus_snoop_o.valid) begin
        id_busy_q[bus_snoop_o.tid] <= 1'b1;
      end
      if (bus_commit_o.valid && !commit_frees) begin
        id_data_q[bus_commit_o.tid] <= 1'b1;
      end
      if (commit_frees) begin
        id_busy_q[bus_commit_o.tid] <= 1'b0;
      end
      if (beat_frees) begin
        id_busy_q[bus_beat_o.tid] <= 1'b0;
        id_data_q[bus_beat_o.tid] <= 1'b0;
      end
    end
  end

  // Follow every data transaction from its commit to its completion. WriteBack and a CBO that
  // moves data end at the acknowledgment to their requester, every other one at its last beat.
  assign commit_data = bus_commit_o.valid && !commit_frees;
  assign commit_writes = commit_data && (index_of(
      bus_commit_o.src
  ) != NumCores) && (bus_commit_o.cmd inside {CMD_WRITE_BACK, CMD_CLEAN_SHARED, CMD_CLEAN_INVALID});
  assign commit_writer = WriterW'({index_of(bus_commit_o.src), bus_commit_o.src_tag});
  assign cmpl_writer = WriterW'({index_of(bus_cmpl_o.dst), bus_cmpl_o.src_tag});

  always_comb begin
    line_in_progress = 1'b0;
    for (int unsigned i = 0; i < TxnIds; i++) begin
      if (id_data_q[i] && (id_line_q[i] == bus_commit_o.line)) begin
        line_in_progress = 1'b1;
      end
    end
    for (int unsigned w = 0; w < NumWriters; w++) begin
      if (writer_busy_q[w] && (writer_line_q[w] == bus_commit_o.line)) begin
        line_in_progress = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_busy_q <= '0;
    end else begin
      if (bus_cmpl_o.valid) begin
        writer_busy_q[cmpl_writer] <= 1'b0;
      end
      if (commit_writes) begin
        writer_busy_q[commit_writer] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_data) begin
      id_line_q[bus_commit_o.tid] <= bus_commit_o.line;
    end
    if (commit_writes) begin
      writer_line_q[commit_writer] <= bus_commit_o.line;
    end
  end

  // Remember a beat 0 taken in the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_taken_q <= 1'b0;
    end else begin
      first_taken_q <= |agent_taken & ~first_taken_q;
    end
  end

  // Remember the last acknowledgment offered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_prev_q <= '0;
    end else begin
      cmpl_prev_q <= mem_bus_cmpl_i;
    end
  end

  // Follow each held request and each retry after a kill
  assign mem_granted = bus_mem_grant_o;

  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      agent_killed[a] = bus_commit_o.valid & bus_commit_o.killed & (index_of(bus_commit_o.src) == a);
      held_fresh[a]   = agent_req[a].valid & (!held_run_q[a] || agent_req[a] != req_prev_q[a]);
      retry_holds[a]  = agent_req[a].valid
                      & (retry_count_q[a] <= CountW'(1) || agent_req[a] == req_prev_q[a]);
      if (a == NumCores) begin
        held_limit[a] = (agent_req[a].cmd == CMD_BACK_INVALIDATE)
                      ? CountW'(HeldBase) : CountW'(HeldBase + WinnerCost * NumCores);
      end else begin
        held_limit[a] = CountW'(HeldBase + WinnerCost * (NumCores - 1));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_run_q  <= '0;
      retry_run_q <= '0;
      req_prev_q  <= '0;
      for (int unsigned a = 0; a < NumReq; a++) begin
        held_count_q[a]   <= '0;
        held_credit_q[a]  <= '0;
        retry_count_q[a]  <= '0;
        retry_credit_q[a] <= '0;
      end
    end else begin
      req_prev_q <= agent_req;
      for (int unsigned a = 0; a < NumReq; a++) begin
        // Restart at a new or changed request, stop at the grant
        if (agent_grant[a] || !agent_req[a].valid) begin
          held_run_q[a] <= 1'b0;
        end else if (held_fresh[a]) begin
          held_run_q[a]    <= 1'b1;
          held_count_q[a]  <= CountW'(1);
          held_credit_q[a] <= '0;
        end else if (held_count_q[a] != '1) begin
          held_count_q[a]  <= held_count_q[a] + 1'b1;
          held_credit_q[a] <= held_credit_q[a] + CountW'(!ids_next_valid_i)
                            + ((mem_granted && a != NumCores) ? CountW'(WinnerCost) : '0);
        end

        // Start at a kill and drop the check if the retry stops or changes
        if (agent_grant[a] || a == NumCores) begin
          retry_run_q[a] <= 1'b0;
        end else if (agent_killed[a] && !retry_run_q[a]) begin
          retry_run_q[a]    <= 1'b1;
          retry_count_q[a]  <= CountW'(1);
          retry_credit_q[a] <= '0;
        end else if (retry_run_q[a]) begin
          if (!retry_holds[a]) begin
            retry_run_q[a] <= 1'b0;
          end else if (retry_count_q[a] != '1) begin
            retry_count_q[a]  <= retry_count_q[a] + 1'b1;
            retry_credit_q[a] <= retry_credit_q[a] + CountW'(!ids_next_valid_i)
                               + (mem_granted ? CountW'(WinnerCost) : '0);
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk_i);
  endclocking

  // The reset only disables the assertions here, which is not a second reset style.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_ni);
  // verilator lint_on SYNCASYNCNET

  // Grants and broadcasts
  a_grant_onehot :
  assert property ($onehot0(agent_grant));

  a_grant_with_broadcast :
  assert property (
    (|agent_grant) == bus_snoop_o.valid
    && (!bus_snoop_o.valid || agent_grant[index_of(
    bus_snoop_o.src
  )]));

  a_broadcast_tid_free :
  assert property (bus_snoop_o.valid |-> !id_busy_q[bus_snoop_o.tid]);

  // No two transactions to one line in the window
  for (genvar k = 0; k < History; k++) begin : gen_window
    a_same_line :
    assert property (
      bus_snoop_o.valid |-> !(history_q[k].valid && history_q[k].line == bus_snoop_o.line));
  end

  // No data transaction to a line whose earlier data transaction is still in progress, whoever
  // requests it
  a_one_data_txn_per_line :
  assert property (commit_data |-> !line_in_progress);

  // Commits at T+4 in broadcast order
  a_commit_in_order :
  assert property (
    bus_commit_o.valid == history_q[History-1].valid
    && (!bus_commit_o.valid || (bus_commit_o.tid == history_q[History-1].tid
                               && bus_commit_o.src == history_q[History-1].src
                               && bus_commit_o.src_tag == history_q[History-1].src_tag
                               && bus_commit_o.cmd == history_q[History-1].cmd
                               && bus_commit_o.line == history_q[History-1].line)));

  // Snoop responses at T+3, echoing the tid, with at most one owner
  for (genvar a = 0; a < NumReq; a++) begin : gen_sresp
    a_sresp_slot :
    assert property (agent_sresp[a].valid == history_q[History-2].valid);
    a_sresp_tid :
    assert property (agent_sresp[a].valid |-> agent_sresp[a].tid == history_q[History-2].tid);
  end

  a_commit_combine :
  assert property (history_q[History-2].valid |=> bus_commit_o.killed == $past(
    combined_kill
  ) && bus_commit_o.shared == $past(
    combined_shared
  ) && bus_commit_o.owner == $past(
    combined_owner
  ));

  // The line order never kills the memory side or a WriteBack, which the requests it holds back
  // may wait for
  a_order_spares :
  assert property (order_kill_t3_i |-> history_q[History-2].valid
                   && (index_of(history_q[History-2].src) < NumCores)
                   && (history_q[History-2].cmd != CMD_WRITE_BACK)
                   && (history_q[History-2].cmd != CMD_BACK_INVALIDATE));

  a_one_owner :
  assert property (history_q[History-2].valid |-> $onehot0(agent_owner));

  // Every ID freed exactly once
  a_commit_free_busy :
  assert property (
    bus_commit_o.valid |-> id_busy_q[bus_commit_o.tid] && !id_data_q[bus_commit_o.tid]);
  a_beat_tid_committed :
  assert property (bus_beat_o.valid |-> id_busy_q[bus_beat_o.tid] && id_data_q[bus_beat_o.tid]);
  a_pool_matches :
  assert property (
    ~ids_free_i == (id_busy_q | (bus_snoop_o.valid ? TxnIds'(1) << bus_snoop_o.tid : '0)));

  // Beats of a line back to back from one source
  a_ready_onehot :
  assert property ($onehot0(agent_ready));

  a_beat_pairs :
  assert property (
    bus_beat_o.valid && !bus_beat_o.beat |=> bus_beat_o.valid && bus_beat_o.beat
                                            && bus_beat_o.tid == $past(
    bus_beat_o.tid
  ));
  a_beat_second :
  assert property (bus_beat_o.valid && bus_beat_o.beat |-> $past(
    bus_beat_o.valid && !bus_beat_o.beat
  ));

  for (genvar s = 0; s < NumReq; s++) begin : gen_source
    a_source_second :
    assert property (
      agent_taken[s] && !first_taken_q |=> agent_taken[s] && agent_beat[s].beat
                                         && agent_beat[s].tid == $past(
      agent_beat[s].tid
    ));
    a_source_first :
    assert property (agent_taken[s] && !first_taken_q |-> !agent_beat[s].beat);
    a_source_holds :
    assert property (agent_beat[s].valid && !agent_ready[s] |=> agent_beat[s].valid && $stable(
      agent_beat[s].tid
    ) && $stable(
      agent_beat[s].beat
    ));
    a_taken_echo :
    assert property (agent_taken[s] |=> bus_beat_o.valid && bus_beat_o.tid == $past(
      agent_beat[s].tid
    ) && bus_beat_o.beat == $past(
      agent_beat[s].beat
    ) && bus_beat_o.err == $past(
      agent_beat[s].err
    ) && bus_beat_o.poison == $past(
      agent_beat[s].poison
    ) && bus_beat_o.data == $past(
      agent_beat[s].data
    ));
  end

  // Completions forwarded registered
  a_cmpl_forward :
  assert property (
    bus_cmpl_o.valid == cmpl_prev_q.valid && (!bus_cmpl_o.valid || bus_cmpl_o == cmpl_prev_q));

  // Requests and grants
  for (genvar a = 0; a < NumReq; a++) begin : gen_request
    if (a < NumCores) begin : gen_l1
      a_grant_requested :
      assert property (agent_grant[a] |-> $past(agent_req[a].valid, 2));

      a_grant_body :
      assert property (agent_grant[a] |-> bus_snoop_o.cmd == $past(agent_req[a].cmd, 2)
                                       && bus_snoop_o.line == $past(agent_req[a].line, 2)
                                       && bus_snoop_o.src_tag == $past(agent_req[a].src_tag, 2));

      a_grant_spacing :
      assert property (agent_grant[a] |=> !agent_grant[a] ##1 !agent_grant[a]);
    end else begin : gen_mem
      // The memory side's head at the grant is the request granted, two back to back at most
      a_grant_requested :
      assert property (agent_grant[a] |-> agent_req[a].valid);

      a_grant_body :
      assert property (agent_grant[a] |-> bus_snoop_o.cmd == agent_req[a].cmd
                                       && bus_snoop_o.line == agent_req[a].line
                                       && bus_snoop_o.src_tag == agent_req[a].src_tag);

      a_grant_spacing :
      assert property (agent_grant[a] && $past(agent_grant[a]) |=> !agent_grant[a]);

      // Hold the memory-side queue as the arbiter expects it
      a_mem_head_hold :
      assert property (mem_bus_req_i.valid && !bus_mem_grant_o |=> $stable(mem_bus_req_i));

      a_mem_next_behind_head :
      assert property (mem_bus_next_i.valid |-> mem_bus_req_i.valid);

      a_mem_next_hold :
      assert property (mem_bus_next_i.valid && !bus_mem_grant_o |=> $stable(mem_bus_next_i));

      a_mem_next_moves_up :
      assert property (
        mem_bus_next_i.valid && bus_mem_grant_o |=> mem_bus_req_i == $past(mem_bus_next_i));
    end

    // A held request is granted within its bound: the base, five cycles per memory-side grant
    // and one per cycle without a free ID. A late grant fails one cycle after the bound.
    a_held_bound :
    assert property (
      held_run_q[a] && agent_req[a].valid && !held_fresh[a]
      |-> held_count_q[a] <= held_limit[a] + held_credit_q[a]);

    a_retry_bound :
    assert property (
      retry_run_q[a] && retry_holds[a] && !agent_grant[a]
      |-> retry_count_q[a] < CountW'(RetryBase + WinnerCost * (NumCores - 1)) + retry_credit_q[a]
                           + (mem_granted ? CountW'(WinnerCost) : '0) + CountW'(!ids_next_valid_i));
  end

  // A freed ID is offered in the next cycle
  a_id_offered :
  assert property (!ids_next_valid_i |-> (ids_free_i & $past(ids_free_i)) == '0);

  // Keep the aged requesters in a strict order
  for (genvar i = 0; i < NumReq; i++) begin : gen_aged
    a_aged_irreflexive :
    assert property (!arb_older_i[i][i]);

    for (genvar j = 0; j < NumReq; j++) begin : gen_pair
      if (i != j) begin : gen_distinct
        a_aged_total :
        assert property (arb_aged_i[i] && arb_aged_i[j] |-> arb_older_i[i][j] != arb_older_i[j][i]);

        a_aged_transitive :
        assert property (
          arb_aged_i[i] && arb_aged_i[j] && arb_older_i[i][j]
          |-> (arb_aged_i & arb_older_i[j] & ~arb_older_i[i]) == '0);
      end
    end
  end

endmodule
