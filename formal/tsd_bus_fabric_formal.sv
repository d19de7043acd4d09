// Bus fabric formal harness

module tsd_bus_fabric_formal
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores    = 2,
  parameter int unsigned LineBits    = 3,
  parameter int unsigned DataBits    = 8,
  parameter bit          MemRequests = 1'b1,
  parameter bit          Progress    = 1'b0,
  parameter int unsigned ProgressMax = tsd_bus_fabric_bound_pkg::held_wait(NumCores, 0, 0),
  parameter bit          Retry       = 1'b0,
  parameter int unsigned RetryStep   = tsd_bus_fabric_bound_pkg::WinnerCost,
  parameter bit          OneLine     = 1'b0,
  parameter bit          LineOrder   = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // Agent stimulus, the memory side last
  input bus_req_t   [NumCores:0] agent_req_i,
  input bus_req_t                mem_next_i,
  input bus_sresp_t [NumCores:0] agent_sresp_i,
  input bus_beat_t  [NumCores:0] agent_beat_i,
  input bus_cmpl_t               mem_cmpl_i,

  // Requester watched for progress
  input logic [AgentW-1:0] watch_index_i
);

  localparam int unsigned NumReq = NumCores + 1;
  localparam int unsigned MemIdx = NumCores;
  localparam int unsigned History = SnoopWindow - 1;
  localparam int unsigned WaitW = 6;
  localparam int unsigned RetryW = 8;
  localparam int unsigned IndexW = $clog2(NumReq);
  localparam int unsigned NumWriters = NumReq << SrcTagW;
  localparam int unsigned WriterW = $clog2(NumWriters);

  // Fabric ports
  logic        [NumCores-1:0] bus_l1_grant;
  logic        [NumCores-1:0] bus_l1_beat_ready;
  logic                       bus_mem_grant;
  logic                       bus_mem_beat_ready;
  bus_snoop_t                 bus_snoop;
  bus_commit_t                bus_commit;
  bus_beat_t                  bus_beat;
  bus_cmpl_t                  bus_cmpl;

  // Stimulus with narrow lines and data
  bus_req_t    [  NumReq-1:0] agent_req;
  bus_req_t                   mem_next;
  bus_beat_t   [  NumReq-1:0] agent_beat;

  // Agent views
  logic        [  NumReq-1:0] agent_grant;
  logic        [  NumReq-1:0] agent_ready;
  logic        [  NumReq-1:0] agent_taken;
  logic        [  NumReq-1:0] agent_owner;

  // Reset sequence
  logic                       first_q = 1'b1;
  logic                       check;
  logic                       check_all;

  // Broadcasts of the last four cycles, index 0 the most recent
  bus_snoop_t  [ History-1:0] history_q;

  // Requests and grants of the last two cycles
  bus_req_t    [  NumReq-1:0] req_d1_q;
  bus_req_t    [  NumReq-1:0] req_d2_q;
  bus_req_t                   next_d1_q;
  logic        [  NumReq-1:0] grant_d1_q;
  logic        [  NumReq-1:0] grant_d2_q;

  // Transaction ID states
  logic        [  TxnIds-1:0] id_busy_q;
  logic        [  TxnIds-1:0] id_data_q;
  logic        [  TxnIds-1:0] id_started_q;
  logic        [  TxnIds-1:0] id_freed_q;
  logic        [  TxnIds-1:0] id_busy_d;
  logic        [  TxnIds-1:0] id_data_d;
  logic        [  TxnIds-1:0] id_started_d;
  logic                       commit_moves;
  logic                       commit_frees;
  logic                       commit_data;
  logic                       beat_frees;

  // Beat sources
  logic        [  NumReq-1:0] second_q;
  bus_beat_t   [  NumReq-1:0] beat_prev_q;
  logic        [  NumReq-1:0] ready_prev_q;
  bus_beat_t                  taken_beat;
  bus_beat_t                  taken_beat_q;
  logic                       any_taken_q;
  bus_cmpl_t                  cmpl_prev_q;

  // Data transactions in progress, by ID until the last beat and by writer until the
  // acknowledgment
  logic                                       commit_writes;
  logic        [  WriterW-1:0]                commit_writer;
  logic        [  WriterW-1:0]                cmpl_writer;
  logic        [   TxnIds-1:0][LineBits-1:0]  id_line_q;
  logic        [   TxnIds-1:0][  IndexW-1:0]  id_src_q;
  logic        [NumWriters-1:0]               writer_busy_q;
  logic        [NumWriters-1:0][LineBits-1:0] writer_line_q;
  logic        [   NumReq-1:0]                agent_holds_answered;
  logic                                       line_in_progress;

  // Progress
  logic        [   WaitW-1:0] wait_q;
  logic        [  RetryW-1:0] wait_credit_q;
  logic        [  AgentW-1:0] watch_q;
  logic                       watch_asks;
  logic                       watch_same;
  logic                       retry_wait_q;
  logic        [  RetryW-1:0] retry_elapsed_q;
  logic        [  RetryW-1:0] retry_credit_q;
  logic                       watch_killed;

  // Narrow lines and data so that unused bits fold away
  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      agent_req[a]       = agent_req_i[a];
      agent_req[a].line  = LineAddrW'(agent_req_i[a].line[LineBits-1:0]);
      agent_beat[a]      = agent_beat_i[a];
      agent_beat[a].data = BeatW'(agent_beat_i[a].data[DataBits-1:0]);
    end
    mem_next      = mem_next_i;
    mem_next.line = LineAddrW'(mem_next_i.line[LineBits-1:0]);
    if (!MemRequests) begin
      agent_req[MemIdx] = '0;
      mem_next          = '0;
    end
  end

  tsd_bus_fabric #(
      .NumCores(NumCores)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .l1_bus_req_i        (agent_req[NumCores-1:0]),
      .bus_l1_grant_o      (bus_l1_grant),
      .l1_bus_sresp_i      (agent_sresp_i[NumCores-1:0]),
      .l1_bus_beat_i       (agent_beat[NumCores-1:0]),
      .bus_l1_beat_ready_o (bus_l1_beat_ready),
      .mem_bus_req_i       (agent_req[MemIdx]),
      .mem_bus_next_i      (mem_next),
      .bus_mem_grant_o     (bus_mem_grant),
      .mem_bus_sresp_i     (agent_sresp_i[MemIdx]),
      .mem_bus_beat_i      (agent_beat[MemIdx]),
      .bus_mem_beat_ready_o(bus_mem_beat_ready),
      .mem_bus_cmpl_i      (mem_cmpl_i),
      .bus_snoop_o         (bus_snoop),
      .bus_commit_o        (bus_commit),
      .bus_beat_o          (bus_beat),
      .bus_cmpl_o          (bus_cmpl)
  );

  assign agent_grant = {bus_mem_grant, bus_l1_grant};
  assign agent_ready = {bus_mem_beat_ready, bus_l1_beat_ready};

  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      agent_taken[a] = agent_ready[a] & agent_beat[a].valid;
      agent_owner[a] = agent_sresp_i[a].valid & agent_sresp_i[a].owner;
    end
  end

  function automatic int unsigned index_of(input logic [AgentW-1:0] agent);
    return (agent == AgentW'(MemAgent)) ? MemIdx : int'(agent);
  endfunction

  function automatic logic one_or_none(input logic [NumReq-1:0] bits);
    return (bits & (bits - 1'b1)) == '0;
  endfunction

  // Start from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  assign check = rst_ni;

  // Leave the safety checks to the other tasks while a bound is checked, to keep its depth
  assign check_all = check && !Progress && !Retry && !LineOrder;

  // ---------------------------------------------------------------------------------------------
  // Harness state

  // Track the window and the requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q  <= '0;
      req_d1_q   <= '0;
      req_d2_q   <= '0;
      next_d1_q  <= '0;
      grant_d1_q <= '0;
      grant_d2_q <= '0;
    end else begin
      history_q  <= {history_q[History-2:0], bus_snoop};
      req_d1_q   <= agent_req;
      req_d2_q   <= req_d1_q;
      next_d1_q  <= mem_next;
      grant_d1_q <= agent_grant;
      grant_d2_q <= grant_d1_q;
    end
  end

  // Decide which commits end their transaction
  always_comb begin
    unique case (bus_commit.cmd)
      CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_WRITE_BACK: commit_moves = 1'b1;
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE: commit_moves = bus_commit.owner;
      default: commit_moves = 1'b0;
    endcase
  end

  assign commit_frees = bus_commit.valid & (bus_commit.killed | ~commit_moves);
  assign commit_data  = bus_commit.valid & ~bus_commit.killed & commit_moves;
  assign beat_frees   = bus_beat.valid & bus_beat.beat;

  // Follow every ID from broadcast to release
  always_comb begin
    id_busy_d    = id_busy_q;
    id_data_d    = id_data_q;
    id_started_d = id_started_q;
    if (bus_snoop.valid) begin
      id_busy_d[bus_snoop.tid] = 1'b1;
    end
    if (commit_data) begin
      id_data_d[bus_commit.tid] = 1'b1;
    end
    if (commit_frees) begin
      id_busy_d[bus_commit.tid] = 1'b0;
    end
    for (int unsigned s = 0; s < NumReq; s++) begin
      if (agent_taken[s] && !agent_beat[s].beat) begin
        id_started_d[agent_beat[s].tid] = 1'b1;
      end
    end
    if (beat_frees) begin
      id_busy_d[bus_beat.tid]    = 1'b0;
      id_data_d[bus_beat.tid]    = 1'b0;
      id_started_d[bus_beat.tid] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q    <= '0;
      id_data_q    <= '0;
      id_started_q <= '0;
      id_freed_q   <= '0;
    end else begin
      id_busy_q    <= id_busy_d;
      id_data_q    <= id_data_d;
      id_started_q <= id_started_d;
      id_freed_q   <= id_busy_q & ~id_busy_d;
    end
  end

  // Remember each source's beat and the beat taken
  always_comb begin
    taken_beat = '0;
    for (int unsigned s = 0; s < NumReq; s++) begin
      if (agent_taken[s]) begin
        taken_beat = agent_beat[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q     <= '0;
      beat_prev_q  <= '0;
      ready_prev_q <= '0;
      taken_beat_q <= '0;
      any_taken_q  <= 1'b0;
      cmpl_prev_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < NumReq; s++) begin
        second_q[s] <= agent_taken[s] & ~agent_beat[s].beat;
      end
      beat_prev_q  <= agent_beat;
      ready_prev_q <= agent_ready;
      taken_beat_q <= taken_beat;
      any_taken_q  <= |agent_taken;
      cmpl_prev_q  <= mem_cmpl_i;
    end
  end

  // Follow every data transaction from its commit to its completion
  assign commit_writes = commit_data && (index_of(
      bus_commit.src
  ) != MemIdx) && ((bus_commit.cmd == CMD_WRITE_BACK) || (bus_commit.cmd == CMD_CLEAN_SHARED) ||
                   (bus_commit.cmd == CMD_CLEAN_INVALID));
  assign commit_writer = WriterW'({index_of(bus_commit.src), bus_commit.src_tag});
  assign cmpl_writer = WriterW'({index_of(bus_cmpl.dst), bus_cmpl.src_tag});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_busy_q <= '0;
      id_line_q     <= '0;
      id_src_q      <= '0;
      writer_line_q <= '0;
    end else begin
      if (bus_cmpl.valid) begin
        writer_busy_q[cmpl_writer] <= 1'b0;
      end
      if (commit_writes) begin
        writer_busy_q[commit_writer] <= 1'b1;
        writer_line_q[commit_writer] <= bus_commit.line[LineBits-1:0];
      end
      if (commit_data) begin
        id_line_q[bus_commit.tid] <= bus_commit.line[LineBits-1:0];
        id_src_q[bus_commit.tid]  <= IndexW'(index_of(bus_commit.src));
      end
    end
  end

  // Find the agents with a data transaction in progress on the line answered at T+3, and any
  // on the line committed now
  always_comb begin
    agent_holds_answered = '0;
    line_in_progress     = 1'b0;
    for (int unsigned i = 0; i < TxnIds; i++) begin
      if (id_data_q[i] && (id_line_q[i] == history_q[2].line[LineBits-1:0])) begin
        agent_holds_answered[id_src_q[i]] = 1'b1;
      end
      if (id_data_q[i] && (id_line_q[i] == bus_commit.line[LineBits-1:0])) begin
        line_in_progress = 1'b1;
      end
    end
    for (int unsigned w = 0; w < NumWriters; w++) begin
      if (writer_busy_q[w] && (writer_line_q[w] == history_q[2].line[LineBits-1:0])) begin
        agent_holds_answered[w>>SrcTagW] = 1'b1;
      end
      if (writer_busy_q[w] && (writer_line_q[w] == bus_commit.line[LineBits-1:0])) begin
        line_in_progress = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Agent behaviour

  // Request only defined commands
  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      assume (!agent_req[a].valid || agent_req[a].cmd <= CMD_BACK_INVALIDATE);
    end
  end

  // Keep the memory side's queue: next only behind a head, both held until the head's grant,
  // and next moved up in the cycle after it
  always_comb begin
    assume (!mem_next.valid || agent_req[MemIdx].valid);
    if (rst_ni && !first_q && req_d1_q[MemIdx].valid && !grant_d1_q[MemIdx]) begin
      assume (agent_req[MemIdx] == req_d1_q[MemIdx]);
    end
    if (rst_ni && !first_q && next_d1_q.valid && !grant_d1_q[MemIdx]) begin
      assume (mem_next == next_d1_q);
    end
    if (rst_ni && !first_q && next_d1_q.valid && grant_d1_q[MemIdx]) begin
      assume (agent_req[MemIdx] == next_d1_q);
    end
  end

  // Answer every broadcast at T+3 with its tid, with at most one owner
  always_comb begin
    for (int unsigned a = 0; a < NumReq; a++) begin
      assume (agent_sresp_i[a].valid == history_q[2].valid);
      assume (!agent_sresp_i[a].valid || agent_sresp_i[a].tid == history_q[2].tid);
    end
    assume (one_or_none(agent_owner));
  end

  // Kill every broadcast to a line while this agent's own data transaction on it is in progress,
  // its own later requests included, as an ordered MSHR or WriteBack does
  always_comb begin
    if (OneLine && history_q[2].valid) begin
      for (int unsigned a = 0; a < NumReq; a++) begin
        if (agent_holds_answered[a]) begin
          assume (agent_sresp_i[a].kill);
        end
      end
    end
  end

  // Send a committed line once, beat 0 then beat 1, holding each until taken
  always_comb begin
    for (int unsigned s = 0; s < NumReq; s++) begin
      if (rst_ni && !first_q && beat_prev_q[s].valid && !ready_prev_q[s]) begin
        assume (agent_beat[s].valid);
        assume (agent_beat[s].tid == beat_prev_q[s].tid);
        assume (agent_beat[s].beat == beat_prev_q[s].beat);
        assume (agent_beat[s].err == beat_prev_q[s].err);
        assume (agent_beat[s].poison == beat_prev_q[s].poison);
        assume (agent_beat[s].data == beat_prev_q[s].data);
      end
      if (second_q[s]) begin
        assume (agent_beat[s].valid);
        assume (agent_beat[s].beat);
        assume (agent_beat[s].tid == beat_prev_q[s].tid);
      end
      if (agent_beat[s].valid && !agent_beat[s].beat) begin
        assume (id_data_q[agent_beat[s].tid]);
        assume (!id_started_q[agent_beat[s].tid]);
      end
      if (agent_beat[s].valid && agent_beat[s].beat) begin
        assume (second_q[s] || (beat_prev_q[s].valid && beat_prev_q[s].beat && !ready_prev_q[s]));
      end
      for (int unsigned o = 0; o < NumReq; o++) begin
        if (o != s) begin
          assume (!(agent_beat[s].valid && agent_beat[o].valid
                    && agent_beat[s].tid == agent_beat[o].tid));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ordering point

  // Commit every broadcast exactly four cycles later, in broadcast order
  always_comb begin
    if (check_all) begin
      assert (bus_commit.valid == history_q[3].valid);
      if (bus_commit.valid) begin
        assert (bus_commit.tid == history_q[3].tid);
        assert (bus_commit.src == history_q[3].src);
        assert (bus_commit.src_tag == history_q[3].src_tag);
        assert (bus_commit.cmd == history_q[3].cmd);
        assert (bus_commit.line == history_q[3].line);
      end
    end
  end

  // Keep one transaction per line in the window
  always_comb begin
    if (check_all && bus_snoop.valid) begin
      for (int unsigned k = 0; k < History; k++) begin
        assert (!(history_q[k].valid && history_q[k].line == bus_snoop.line));
      end
    end
  end

  // Commit no data transaction to a line with one in progress, whoever requests it
  always_comb begin
    if (check_all && OneLine && commit_data) begin
      assert (!line_in_progress);
    end
    if (check_all && OneLine) begin
      for (int unsigned i = 0; i < TxnIds; i++) begin
        assert (!id_data_q[i] || (id_src_q[i] < IndexW'(NumReq)));
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Grants

  // Grant at most one requester a cycle, one that asked two cycles before, with its request
  always_comb begin
    if (check_all) begin
      assert (one_or_none(agent_grant));
      assert ((|agent_grant) == bus_snoop.valid);
      for (int unsigned a = 0; a < NumCores; a++) begin
        if (agent_grant[a]) begin
          assert (index_of(bus_snoop.src) == a);
          assert (req_d2_q[a].valid);
          assert (bus_snoop.cmd == req_d2_q[a].cmd);
          assert (bus_snoop.line == req_d2_q[a].line);
          assert (bus_snoop.src_tag == req_d2_q[a].src_tag);
          assert (!grant_d1_q[a] && !grant_d2_q[a]);
        end
      end

      // The memory side is granted its head, at most two cycles in a row
      if (bus_mem_grant) begin
        assert (index_of(bus_snoop.src) == MemIdx);
        assert (agent_req[MemIdx].valid);
        assert (bus_snoop.cmd == agent_req[MemIdx].cmd);
        assert (bus_snoop.line == agent_req[MemIdx].line);
        assert (bus_snoop.src_tag == agent_req[MemIdx].src_tag);
        assert (!grant_d1_q[MemIdx] || !grant_d2_q[MemIdx]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Transaction IDs

  // Grant only a free ID and free each one once, at the point its command calls for
  always_comb begin
    if (check_all) begin
      if (bus_snoop.valid) begin
        assert (!id_busy_q[bus_snoop.tid]);
      end
      if (bus_commit.valid) begin
        assert (id_busy_q[bus_commit.tid]);
        assert (!id_data_q[bus_commit.tid]);
      end
      if (bus_beat.valid) begin
        assert (id_data_q[bus_beat.tid]);
      end
      assert (~u_dut.u_ids.free_q == (id_busy_q | (bus_snoop.valid ? TxnIds'(1) << bus_snoop.tid : '0)));
      if (!u_dut.u_ids.next_valid_q) begin
        assert ((u_dut.u_ids.free_q & ~id_freed_q) == '0);
      end
    end
  end

  // Keep the harness ID states consistent
  always_comb begin
    if (check_all) begin
      assert ((id_data_q & ~id_busy_q) == '0);
      assert ((id_started_q & ~id_data_q) == '0);
      for (int unsigned s = 0; s < NumReq; s++) begin
        if (second_q[s]) begin
          assert (id_started_q[beat_prev_q[s].tid]);
        end
      end
    end
  end

  // Keep the aged requesters in a strict order and the next ID free
  always_comb begin
    if (check_all) begin
      for (int unsigned i = 0; i < NumReq; i++) begin
        assert (!u_dut.u_arbiter.older_q[i][i]);
        for (int unsigned j = 0; j < NumReq; j++) begin
          if (i != j && u_dut.u_arbiter.aged_q[i] && u_dut.u_arbiter.aged_q[j]) begin
            assert (u_dut.u_arbiter.older_q[i][j] != u_dut.u_arbiter.older_q[j][i]);
            for (int unsigned k = 0; k < NumReq; k++) begin
              if (k != i && k != j && u_dut.u_arbiter.aged_q[k] && u_dut.u_arbiter.older_q[i][j]
                  && u_dut.u_arbiter.older_q[j][k]) begin
                assert (u_dut.u_arbiter.older_q[i][k]);
              end
            end
          end
        end
      end
      if (u_dut.u_ids.next_valid_q) begin
        assert (u_dut.u_ids.free_q[u_dut.u_ids.next_tid_q]);
      end
      assert (u_dut.u_beats.second_q == (|second_q));
      if (|second_q) begin
        assert (u_dut.u_beats.second_src_q == second_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Response channel

  // Take beat 1 from the source of beat 0 in the next cycle, and nothing else then
  always_comb begin
    if (check_all) begin
      assert (one_or_none(agent_ready));
      for (int unsigned s = 0; s < NumReq; s++) begin
        if (second_q[s]) begin
          assert (agent_ready == NumReq'(1) << s);
        end
        if (agent_taken[s] && agent_beat[s].beat) begin
          assert (second_q[s]);
        end
      end
    end
  end

  // Broadcast each taken beat one cycle later, beat 1 right behind beat 0
  always_comb begin
    if (check_all) begin
      assert (bus_beat.valid == any_taken_q);
      if (bus_beat.valid) begin
        assert (bus_beat.tid == taken_beat_q.tid);
        assert (bus_beat.beat == taken_beat_q.beat);
        assert (bus_beat.err == taken_beat_q.err);
        assert (bus_beat.poison == taken_beat_q.poison);
        assert (bus_beat.data == taken_beat_q.data);
      end
    end
  end

  // Forward acknowledgments one cycle later
  always_comb begin
    if (check_all) begin
      assert (bus_cmpl.valid == cmpl_prev_q.valid);
      if (bus_cmpl.valid) begin
        assert (bus_cmpl == cmpl_prev_q);
      end
    end
  end

  // Reach a commit, a killed retry, and both beats of a line
  if (!LineOrder) begin : gen_reach
    always_comb begin
      if (check_all) begin
        cover (commit_data);
        cover (bus_commit.valid && bus_commit.killed);
        cover (beat_frees);
        cover (u_dut.u_arbiter.aged_q != '0 && (agent_grant & u_dut.u_arbiter.aged_q) != '0);
        cover (bus_mem_grant && grant_d1_q[MemIdx]);
        cover (bus_mem_grant && req_d2_q[0].valid && req_d2_q[0].line == bus_snoop.line);
        cover (bus_mem_grant && grant_d1_q[MemIdx] && req_d2_q[0].valid
               && req_d2_q[0].line == bus_snoop.line);
        cover (bus_commit.valid && u_dut.u_order.record_valid_q != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Line order

  if (LineOrder) begin : gen_line_order
    logic [NumCores-1:0] order_pass;
    logic [NumCores-1:0] order_passed_q;
    logic [  AgentW-1:0] order_watch_q;

    // Watch one L1 for the whole run
    always_ff @(posedge clk_i) begin
      order_watch_q <= watch_index_i;
    end

    always_comb begin
      assume (first_q || watch_index_i == order_watch_q);
      assume (watch_index_i < AgentW'(NumCores));
    end

    // Leave BackInvalidates to the memory side, as the L1s do
    always_comb begin
      for (int unsigned a = 0; a < NumCores; a++) begin
        assume (!agent_req[a].valid || agent_req[a].cmd != CMD_BACK_INVALIDATE);
      end
    end

    // Find another L1's request that commits on the watched L1's recorded line
    always_comb begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        order_pass[c] = bus_commit.valid && !bus_commit.killed && (index_of(bus_commit.src) == c)
                      && (c != int'(watch_index_i)) && (bus_commit.cmd != CMD_WRITE_BACK)
                      && u_dut.u_order.record_valid_q[watch_index_i]
                      && (u_dut.u_order.record_q[watch_index_i].line == bus_commit.line);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        order_passed_q <= '0;
      end else if (u_dut.u_order.create_t4[watch_index_i]) begin
        order_passed_q <= '0;
      end else begin
        order_passed_q <= order_passed_q | order_pass;
      end
    end

    // Pass a recorded request on its line at most once from each other L1
    always_comb begin
      if (check) begin
        assert ((order_pass & order_passed_q) == '0);
        cover (order_pass != '0);
        cover (u_dut.u_order.kill_t3_q);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Progress

  if (Progress) begin : gen_progress
    // Watch one requester for the whole run
    always_ff @(posedge clk_i) begin
      watch_q <= watch_index_i;
    end

    always_comb begin
      assume (first_q || watch_index_i == watch_q);
      assume (watch_index_i <= AgentW'(MemIdx));
    end

    assign watch_asks = agent_req[watch_index_i].valid;
    assign watch_same = req_d1_q[watch_index_i] == agent_req[watch_index_i];

    // Hold the watched request until its grant
    always_comb begin
      if (!first_q && req_d1_q[watch_index_i].valid && !agent_grant[watch_index_i]
          && watch_index_i != AgentW'(MemIdx)) begin
        assume (watch_same);
      end
    end

    // Count the cycles the watched request waits, with credits from its first A2 cycle on
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q        <= '0;
        wait_credit_q <= '0;
      end else if (!watch_asks || agent_grant[watch_index_i]) begin
        wait_q        <= '0;
        wait_credit_q <= '0;
      end else if (wait_q != '1 && wait_credit_q < RetryW'(200)) begin
        wait_q <= wait_q + 1'b1;
        if (wait_q != '0) begin
          wait_credit_q <= wait_credit_q + (bus_mem_grant ? RetryW'(RetryStep) : '0)
                           + RetryW'(!u_dut.u_ids.next_valid_q);
        end
      end
    end

    // Grant within ProgressMax plus RetryStep per memory-side grant and one per cycle without a
    // free ID. The memory side itself waits one RetryStep longer, for the last L1.
    always_comb begin
      if (check) begin
        assert (RetryW'(wait_q) <= RetryW'(ProgressMax) + wait_credit_q
                + ((watch_index_i == AgentW'(MemIdx)) ? RetryW'(RetryStep) : '0));
      end
    end
  end else if (Retry) begin : gen_retry
    localparam int unsigned RetryBound = tsd_bus_fabric_bound_pkg::retry_wait(NumCores, 0, 0);

    // Watch one requester for the whole run
    always_ff @(posedge clk_i) begin
      watch_q <= watch_index_i;
    end

    always_comb begin
      assume (first_q || watch_index_i == watch_q);
      assume (watch_index_i <= AgentW'(MemIdx - 1));
    end

    assign watch_asks = agent_req[watch_index_i].valid;
    assign watch_same = req_d1_q[watch_index_i] == agent_req[watch_index_i];
    assign watch_killed = bus_commit.valid && bus_commit.killed && index_of(
        bus_commit.src
    ) == watch_index_i;

    // Start at a kill of the watched requester and stop at its next grant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        retry_wait_q    <= 1'b0;
        retry_elapsed_q <= '0;
        retry_credit_q  <= '0;
      end else if (agent_grant[watch_index_i]) begin
        retry_wait_q <= 1'b0;
      end else if (!retry_wait_q && watch_killed) begin
        retry_wait_q    <= 1'b1;
        retry_elapsed_q <= RetryW'(1);
        retry_credit_q  <= '0;
      end else if (retry_wait_q && retry_elapsed_q != '1 && retry_credit_q < RetryW'(200)) begin
        retry_elapsed_q <= retry_elapsed_q + 1'b1;
        retry_credit_q  <= retry_credit_q + (bus_mem_grant ? RetryW'(RetryStep) : '0)
                           + RetryW'(!u_dut.u_ids.next_valid_q);
      end
    end

    // Keep the retry asking, unchanged after its first cycle, until its grant
    always_comb begin
      if (retry_wait_q) begin
        assume (watch_asks);
      end
      if (retry_wait_q && retry_elapsed_q > RetryW'(1)) begin
        assume (watch_same);
      end
    end

    // Grant within seven cycles plus RetryStep per other requester and per memory-side grant,
    // plus one per cycle without a free ID
    always_comb begin
      if (check && retry_wait_q && !agent_grant[watch_index_i]) begin
        assert (retry_elapsed_q < RetryW'(RetryBound) + retry_credit_q
                + (bus_mem_grant ? RetryW'(RetryStep) : '0) + RetryW'(!u_dut.u_ids.next_valid_q));
      end
    end

    assign wait_q        = '0;
    assign wait_credit_q = '0;
  end else begin : gen_no_progress
    assign watch_asks    = 1'b0;
    assign watch_same    = 1'b0;
    assign wait_q        = '0;
    assign wait_credit_q = '0;
    assign watch_q       = '0;
  end

  if (!Retry || Progress) begin : gen_no_retry
    assign retry_wait_q    = 1'b0;
    assign retry_elapsed_q = '0;
    assign retry_credit_q  = '0;
    assign watch_killed    = 1'b0;
  end

endmodule
