// Slot reservation directed tests

module tb_slot_rsv;

  import tsd_pkg::*;

  localparam int unsigned Agents = 2;
  localparam int unsigned HoldCycles = 96;
  localparam int unsigned IdleCycles = 511;
  localparam int unsigned HoldsW = $clog2(Agents + 1);

  typedef struct packed {
    logic                 valid;
    logic                 killed;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    logic [LineAddrW-1:0] line;
    logic                 rsv;
  } pending_t;

  logic                 clk;
  logic                 rst_n;

  // Client side of the reservations
  logic                 valid;
  logic [   AgentW-1:0] src;
  logic [  SrcTagW-1:0] src_tag;
  logic [LineAddrW-1:0] line;
  logic                 want;
  logic                 done;
  bus_commit_t          commit;
  logic                 match;
  logic                 hold;
  logic                 wait_kill;
  logic [   HoldsW-1:0] holds;
  logic [   HoldsW-1:0] ahead;
  logic                 set_any;
  logic [   Agents-1:0] expire;
  logic [   Agents-1:0] gone;

  // Broadcasts on their way to the commit
  pending_t [3:0]       pending_q;

  int unsigned          errors;
  int unsigned          passed;
  int unsigned          failed;
  int unsigned          returns_at_limit;
  longint               cycle;

  tsd_slot_rsv #(
    .Agents    (Agents),
    .HoldCycles(HoldCycles),
    .IdleCycles(IdleCycles)
  ) u_dut (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
    .client_rsv_valid_i       (valid),
    .client_rsv_src_i         (src),
    .client_rsv_src_tag_i     (src_tag),
    .client_rsv_line_i        (line),
    .client_rsv_cmd_i         (CMD_READ_SHARED),
    .client_rsv_want_i        (want),
    .client_rsv_take_i        (valid && !want),
    .client_rsv_seen_i        (valid),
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

  tsd_slot_rsv_chk #(
    .Agents(Agents)
  ) u_chk (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .valid_q           (u_dut.valid_q),
    .hand              (u_dut.hand),
    .seen              (u_dut.seen),
    .set               (u_dut.set),
    .head_q            (u_dut.head_q),
    .queued_q          (u_dut.queued_q),
    .before_q          (u_dut.before_q),
    .rsv_client_wait_o (wait_kill),
    .rsv_client_match_o(match)
  );

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever begin
      #5 clk = 1'b1;
      cycle++;
      #5 clk = 1'b0;
    end
  end

  // Commit every broadcast four cycles later, killed when it was
  always_comb begin
    commit         = '0;
    commit.valid   = pending_q[3].valid;
    commit.killed  = pending_q[3].killed;
    commit.src     = pending_q[3].src;
    commit.src_tag = pending_q[3].src_tag;
    commit.cmd     = CMD_READ_SHARED;
    commit.line    = pending_q[3].line;
    done           = pending_q[3].valid && pending_q[3].rsv && !pending_q[3].killed;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q[0].valid   <= valid;
      pending_q[0].killed  <= want || wait_kill;
      pending_q[0].src     <= src;
      pending_q[0].src_tag <= src_tag;
      pending_q[0].line    <= line;
      pending_q[0].rsv     <= match && !want;
      pending_q[3:1]       <= pending_q[2:0];
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("[%0d] %s", cycle, text);
  endfunction

  // Drive one broadcast for one cycle, killed for want of a slot or given one
  task automatic broadcast(input int unsigned agent, input int unsigned tag,
                           input int unsigned at_line, input bit no_slot);
    valid   = 1'b1;
    src     = AgentW'(agent);
    src_tag = SrcTagW'(tag);
    line    = LineAddrW'(at_line);
    want    = no_slot;
    @(negedge clk);
    valid = 1'b0;
    want  = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic finish_case(input string name, input int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  // A reserved request comes back in the cycle its reservation would expire, while an older
  // killed request of its L1 is recorded. It keeps the reservation, and the recorded request
  // keeps its place.
  task automatic return_at_limit();
    int unsigned errors_before;
    errors_before = errors;
    $display("[%0d] return_at_limit: reserve tag 1, record tag 2, wait for the idle limit", cycle);
    broadcast(0, 1, 16, 1'b1);
    if (!u_dut.valid_q[0] || (u_dut.entry_q[0].src_tag != SrcTagW'(1))) begin
      fail("tag 1 did not take the reservation");
    end
    idle(2);
    broadcast(0, 2, 32, 1'b1);
    if (!u_dut.head_q[0].valid || (u_dut.head_q[0].src_tag != SrcTagW'(2))) begin
      fail("tag 2 was not recorded");
    end

    // Come back in the last cycle of the idle limit
    while (u_dut.idle_q[0] != 9'(IdleCycles)) begin
      @(negedge clk);
    end
    valid   = 1'b1;
    src     = AgentW'(0);
    src_tag = SrcTagW'(1);
    line    = LineAddrW'(16);
    want    = 1'b1;
    #1;
    if (match) returns_at_limit++;
    if (!match) fail("tag 1 did not match its reservation in the last idle cycle");
    @(negedge clk);
    valid = 1'b0;
    want  = 1'b0;
    if (!u_dut.valid_q[0] || (u_dut.entry_q[0].src_tag != SrcTagW'(1))) begin
      fail("tag 1 lost its reservation although it came back");
    end
    idle(4);

    // Tag 2 is still the oldest recorded request and is not held back for a younger one
    valid   = 1'b1;
    src     = AgentW'(0);
    src_tag = SrcTagW'(2);
    line    = LineAddrW'(32);
    want    = 1'b1;
    #1;
    if (wait_kill) fail("tag 2 was held back behind a younger request of its L1");
    @(negedge clk);
    valid = 1'b0;
    want  = 1'b0;
    idle(4);

    // Tag 1 commits with its slot, and the reservation goes on to tag 2
    broadcast(0, 1, 16, 1'b0);
    idle(5);
    if (!u_dut.valid_q[0] || (u_dut.entry_q[0].src_tag != SrcTagW'(2))) begin
      fail("the reservation was not handed on to tag 2");
    end
    $display("[%0d] return_at_limit: %0d returns in the last idle cycle", cycle,
             returns_at_limit);
    if (returns_at_limit == 0) fail("no request came back in the last idle cycle");
    finish_case("return_at_limit", errors_before);
  endtask

  initial begin
    errors           = 0;
    passed           = 0;
    failed           = 0;
    returns_at_limit = 0;
    valid            = 1'b0;
    src              = '0;
    src_tag          = '0;
    line             = '0;
    want             = 1'b0;
    rst_n            = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    return_at_limit();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("slot reservation tests failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #200000;
    $fatal(1, "watchdog expired");
  end

endmodule
