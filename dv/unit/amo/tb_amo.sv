// Atomics unit testbench

module tb_amo;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;

  localparam int unsigned Threads = ThreadsPerCore;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  // DUT inputs
  tsd_cfg_t                         cfg;
  au_req_t                          cp_req;
  logic                             tp_claim;
  au_op_t                           tp_op;
  au_lookup_t                       tp_lookup;
  logic        [Threads-1:0]        tp_sc_pending;
  au_write_t                        tp_write;
  au_write_t                        tp_replay;
  au_line_t                         tp_evict;
  au_op_t                           mf_op;
  au_write_t                        mf_write;
  au_lr_end_t                       mf_lr_end;
  l1_window_t  [SnoopWindow-1:0]    sp_window;
  au_line_t                         sp_inval;
  au_line_t                         sp_commit;
  au_line_t                         sp_kill;

  // MSHR serve stage, driven as the MSHR file drives its atomic hand-off
  mshr_entry_t [Mshrs-1:0]          srv_entries;
  logic                             srv_valid;
  logic                             srv_atomic;
  logic                             srv_step;
  logic                             srv_merge;
  mshr_target_t                     srv_target;
  logic        [MshrW-1:0]          srv_idx;
  au_write_t                        mshr_write;
  au_lr_end_t                       mshr_lr_end;
  au_write_t                        mf_write_in;
  au_lr_end_t                       mf_lr_end_in;

  // DUT outputs
  au_rsp_t                          rsp;
  au_replay_t  [AtomicStages-1:0]   replay;
  au_lookup_rsp_t                   lookup_rsp;
  au_protect_t [Threads-1:0]        tp_protect;
  au_protect_t [Threads-1:0]        sp_protect;
  au_line_t    [Threads-1:0]        block;
  l1_pend_wr_t [AtomicStages-1:0]   pend_wr;
  logic                             rsp_next;
  da_wr_t                           da_wr;
  perf_event_t                      perf;
  logic                             mf_ready;
  au_mf_result_t                    mf_result;

  tsd_atomics u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .cfg_au_i          (cfg),
    .cp_au_req_i       (cp_req),
    .cp_au_lr_passed_i ('0),
    .au_cp_rsp_a2_o    (rsp),
    .au_cp_replay_o    (replay),
    .tp_au_claim_s2_i  (tp_claim),
    .tp_au_op_s2_i     (tp_op),
    .tp_au_lookup_s2_i (tp_lookup),
    .au_tp_lookup_s2_o (lookup_rsp),
    .tp_au_sc_pending_i(tp_sc_pending),
    .tp_au_write_i     (tp_write),
    .tp_au_replay_i    (tp_replay),
    .tp_au_evict_i     (tp_evict),
    .au_tp_protect_o   (tp_protect),
    .au_tp_block_o     (block),
    .au_tp_pend_wr_o   (pend_wr),
    .au_tp_rsp_next_o  (rsp_next),
    .au_da_wr_a2_o     (da_wr),
    .au_perf_a2_o      (perf),
    .mf_au_op_i        (mf_op),
    .au_mf_ready_o     (mf_ready),
    .au_mf_result_a2_o (mf_result),
    .mf_au_write_i     (mf_write_in),
    .mf_au_lr_end_i    (mf_lr_end_in),
    .sp_au_window_i    (sp_window),
    .sp_au_inval_i     (sp_inval),
    .sp_au_commit_i    (sp_commit),
    .sp_au_kill_i      (sp_kill),
    .au_sp_protect_o   (sp_protect)
  );

  // Report the ends of MSHR targets through the MSHR's own hand-off logic
  tsd_mshr_atomic u_mshr_atomic (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .entry_i       (srv_entries),
    .srv_valid_i   (srv_valid),
    .srv_atomic_i  (srv_atomic),
    .srv_step_i    (srv_step),
    .srv_merge_i   (srv_merge),
    .srv_target_i  (srv_target),
    .srv_idx_i     (srv_idx),
    .srv_word_i    ('0),
    .srv_poison_i  (1'b0),
    .au_mf_ready_i (1'b0),
    .srv_au_sent_o (),
    .mf_au_op_o    (),
    .mf_au_write_o (mshr_write),
    .mf_au_lr_end_o(mshr_lr_end),
    .srv_zero_o    (),
    .zero_fill_o   ()
  );

  assign mf_write_in  = mf_write.valid ? mf_write : mshr_write;
  assign mf_lr_end_in = mf_lr_end.valid ? mf_lr_end : mshr_lr_end;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Record one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) begin
        $error("tb_amo: cycle %0d: %s", cycle, what);
      end
    end
  endfunction

  // Reference AMO: the new aligned word for a function, byte enables, memory word and operand
  function automatic logic [63:0] ref_amo(input amo_fn_e fn, input logic [7:0] be,
                                          input logic [63:0] memory, input logic [63:0] operand);
    logic [63:0] result;
    result = memory;
    if (be == 8'hff) begin
      longint signed sa;
      longint signed sb;
      longint unsigned ua;
      longint unsigned ub;
      sa = memory;
      sb = operand;
      ua = memory;
      ub = operand;
      case (fn)
        AMO_SWAP: result = operand;
        AMO_ADD:  result = memory + operand;
        AMO_XOR:  result = memory ^ operand;
        AMO_AND:  result = memory & operand;
        AMO_OR:   result = memory | operand;
        AMO_MIN:  result = (sa < sb) ? memory : operand;
        AMO_MAX:  result = (sa > sb) ? memory : operand;
        AMO_MINU: result = (ua < ub) ? memory : operand;
        AMO_MAXU: result = (ua > ub) ? memory : operand;
        default:  result = operand;
      endcase
    end else begin
      int signed   sa;
      int signed   sb;
      int unsigned ua;
      int unsigned ub;
      int unsigned lane;
      logic [31:0] r;
      lane = (be == 8'hf0) ? 32 : 0;
      ua = memory[lane+:32];
      ub = operand[lane+:32];
      sa = memory[lane+:32];
      sb = operand[lane+:32];
      case (fn)
        AMO_SWAP: r = ub;
        AMO_ADD:  r = ua + ub;
        AMO_XOR:  r = ua ^ ub;
        AMO_AND:  r = ua & ub;
        AMO_OR:   r = ua | ub;
        AMO_MIN:  r = (sa < sb) ? ua : ub;
        AMO_MAX:  r = (sa > sb) ? ua : ub;
        AMO_MINU: r = (ua < ub) ? ua : ub;
        AMO_MAXU: r = (ua > ub) ? ua : ub;
        default:  r = ub;
      endcase
      result[lane+:32] = r;
    end
    return result;
  endfunction

  // Reference reservations, updated from what the unit reports and from the driven events
  logic [Threads-1:0]        ref_resv_valid;
  logic [LineAddrW-1:0]      ref_resv_line[Threads];

  // Expected completions, keyed by the cycle they are due
  typedef struct {
    int unsigned      due;
    logic             from_mshr;
    logic [1:0]       thread;
    logic [2:0]       tag;
    au_kind_e         kind;
    logic [WordW-1:0] rsp_data;
    rsp_status_e      status;
    logic             write;
    logic [WordW-1:0] new_word;
    logic             new_poison;
    logic [RowW-1:0]  row;
    logic [WordAddrW-1:0] word;
    logic [WayW-1:0]  way;
    logic             resv_ok;
  } expect_t;

  expect_t expected[$];

  // Apply a completion to the reference reservations. A write ends other threads' reservations
  // on the line, and those their LRs in flight would set.
  function automatic void update_reference(input expect_t e);
    logic [LineAddrW-1:0] line;
    line = e.word[WordAddrW-1:WordSelW];
    if (e.write) begin
      for (int t = 0; t < Threads; t++) begin
        if (t != e.thread && ref_resv_line[t] == line) ref_resv_valid[t] = 1'b0;
      end
      foreach (expected[i]) begin
        if (expected[i].kind == AU_LR && expected[i].thread != e.thread
            && expected[i].word[WordAddrW-1:WordSelW] == line) begin
          expected[i].resv_ok = 1'b0;
        end
      end
    end
    if (e.kind == AU_SC) ref_resv_valid[e.thread] = 1'b0;
    if (e.kind == AU_LR) begin
      ref_resv_valid[e.thread] = e.status == RSP_OKAY && e.resv_ok;
      ref_resv_line[e.thread]  = line;
    end
  endfunction

  // Expected outcome of an SC entering now: completions due in this cycle end the reservation
  // before the SC sees it, and LRs completing now set theirs only for later passes
  function automatic bit ref_sc_ok(input logic [1:0] thread, input logic [LineAddrW-1:0] line);
    bit held;
    held = ref_resv_valid[thread] && ref_resv_line[thread] == line;
    foreach (expected[i]) begin
      if (expected[i].due == cycle) begin
        if (expected[i].kind == AU_SC && expected[i].thread == thread) held = 0;
        if (expected[i].write && expected[i].thread != thread
            && expected[i].word[WordAddrW-1:WordSelW] == line) held = 0;
      end
    end
    return held;
  endfunction
  int unsigned completions;
  int unsigned last_rsp_cycle;
  logic [WordW-1:0] last_rsp_data;
  rsp_status_e last_rsp_status;

  // Compare each A2 completion with the oldest expectation due this cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (expected.size() != 0 && expected[0].due == cycle) begin
        expect_t e;
        logic [RowW-1:0] row;
        logic [CheckW-1:0] check_field;
        e = expected.pop_front();
        update_reference(e);
        check(rsp.valid, $sformatf("no response for thread %0d tag %0d", e.thread, e.tag));
        if (rsp.valid) begin
          check(rsp.rsp.thread == e.thread && rsp.rsp.tag == e.tag && rsp.from_mshr == e.from_mshr,
                $sformatf("response thread %0d tag %0d, expected %0d %0d", rsp.rsp.thread,
                          rsp.rsp.tag, e.thread, e.tag));
          check(rsp.rsp.data == e.rsp_data,
                $sformatf("response data %h, expected %h", rsp.rsp.data, e.rsp_data));
          check(rsp.rsp.status == e.status,
                $sformatf("response status %s, expected %s", rsp.rsp.status.name(),
                          e.status.name()));
        end
        check_field = tsd_secded_pkg::check_bits(e.new_word) ^ {CheckW{e.new_poison}};
        row = e.row;
        row[e.word[1:0]*CodeW+:CodeW] = {check_field, e.new_word};
        if (e.from_mshr) begin
          check(!da_wr.valid, "MSHR atomic wrote the array");
          check(mf_result.valid && mf_result.write == e.write
                && mf_result.word == e.word[2:0]
                && (!e.write || (mf_result.data == e.new_word && mf_result.poison == e.new_poison)),
                $sformatf("MSHR result write %0d data %h, expected %0d %h", mf_result.write,
                          mf_result.data, e.write, e.new_word));
        end else begin
          check(da_wr.valid == e.write, $sformatf("row write %0d, expected %0d", da_wr.valid,
                                                  e.write));
          if (e.write && da_wr.valid) begin
            check(da_wr.row == row && da_wr.way == e.way && da_wr.set == e.word[WordSelW+:IndexW]
                  && da_wr.bank == e.word[2],
                  $sformatf("row write of word %h differs: new word %h", e.word, e.new_word));
          end
        end
        check(perf.valid == (e.write || (e.kind == AU_LR && e.status == RSP_OKAY)),
              "perform event");
      end else begin
        check(!rsp.valid, $sformatf("unexpected response thread %0d tag %0d", rsp.rsp.thread,
                                    rsp.rsp.tag));
        check(!da_wr.valid, "unexpected row write");
      end
      if (rsp.valid) begin
        completions++;
        last_rsp_cycle  = cycle;
        last_rsp_data   = rsp.rsp.data;
        last_rsp_status = rsp.rsp.status;
      end
    end
  end

  // Clear the inputs
  task automatic idle_inputs();
    cp_req        = '0;
    tp_claim      = 1'b0;
    tp_op         = '0;
    tp_lookup     = '0;
    tp_sc_pending = '0;
    tp_write      = '0;
    tp_replay     = '0;
    tp_evict      = '0;
    mf_op         = '0;
    mf_write      = '0;
    mf_lr_end     = '0;
    srv_entries   = '0;
    srv_valid     = 1'b0;
    srv_atomic    = 1'b0;
    srv_step      = 1'b0;
    srv_merge     = 1'b0;
    srv_target    = '0;
    srv_idx       = '0;
    sp_window     = '0;
    sp_inval      = '0;
    sp_commit     = '0;
    sp_kill       = '0;
  endtask

  // Wait for the next input slot, just after a falling edge
  task automatic step(input int unsigned n = 1);
    repeat (n) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    idle_inputs();
    expected.delete();
    ref_resv_valid = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic [LineAddrW-1:0] line_of_w(input logic [WordAddrW-1:0] word);
    return word[WordAddrW-1:WordSelW];
  endfunction

  // Present one atomic in the current cycle and queue what it must do two cycles later.
  // The caller has just stepped; this cycle's other inputs may still be set after the call.
  task automatic present(input au_kind_e kind, input amo_fn_e fn, input logic [1:0] thread,
                         input logic [2:0] tag, input logic [WordAddrW-1:0] word,
                         input logic [7:0] be, input logic [63:0] operand,
                         input logic [63:0] memory, input logic poison = 1'b0,
                         input logic from_mshr = 1'b0, input logic sc_fail = 1'b0,
                         input logic expect_sc_ok = 1'b0);
    au_op_t  op;
    expect_t e;
    op            = '0;
    op.valid      = 1'b1;
    op.kind       = kind;
    op.amo_fn     = fn;
    op.sc_fail    = sc_fail;
    op.thread     = thread;
    op.qidx       = QueueW'(tag);
    op.tag        = tag;
    op.word       = word;
    op.way        = WayW'(stim_range(StreamTest, 0, Ways - 1));
    op.be         = be;
    op.operand    = operand;
    op.old_word   = memory;
    op.old_poison = poison;
    for (int unsigned i = 0; i < RowW / 32; i++) begin
      op.row[i*32+:32] = stim_word(StreamTest);
    end
    if (from_mshr) begin
      op.row = '0;
      mf_op  = op;
    end else begin
      tp_claim = 1'b1;
      tp_op    = op;
    end

    e.due        = cycle + 2;
    e.from_mshr  = from_mshr;
    e.thread     = thread;
    e.tag        = tag;
    e.kind       = kind;
    e.word       = word;
    e.way        = op.way;
    e.row        = op.row;
    e.new_poison = poison && (be != 8'hff);
    e.resv_ok    = 1'b1;
    e.status     = (poison && kind != AU_SC) ? RSP_POISON : RSP_OKAY;
    e.rsp_data   = memory;
    e.write      = 1'b0;
    e.new_word   = memory;
    case (kind)
      AU_AMO: begin
        e.write    = !poison;
        e.new_word = ref_amo(fn, be, memory, operand);
      end
      AU_SC: begin
        e.write    = expect_sc_ok;
        e.rsp_data = expect_sc_ok ? 64'd0 : 64'd1;
        e.new_word = ref_amo(AMO_SWAP, be, memory, operand);
      end
      default: ;
    endcase
    expected.push_back(e);
  endtask

  // End one MSHR target in the serve stage, with or without a fill error, as the MSHR file
  // would: an atomic with an error skips the atomics unit, and only a store without one merges
  task automatic mshr_end(input target_kind_e kind, input logic [1:0] thread,
                          input logic [LineAddrW-1:0] line, input logic err,
                          input mshr_req_e req = MREQ_UNIQUE);
    srv_idx                   = MshrW'(stim_range(StreamTest, 0, Mshrs - 1));
    srv_entries[srv_idx]      = '0;
    srv_entries[srv_idx].valid = 1'b1;
    srv_entries[srv_idx].line = line;
    srv_entries[srv_idx].req  = req;
    srv_entries[srv_idx].err  = err;
    srv_target                = '0;
    srv_target.kind           = kind;
    srv_target.thread         = thread;
    srv_valid                 = 1'b1;
    srv_step                  = 1'b1;
    srv_atomic                = !err && (kind inside {TGT_AMO, TGT_LR, TGT_SC});
    srv_merge                 = (kind == TGT_STORE) && !err;
  endtask

  // Protection of a line as the snoop pipeline sees it
  function automatic int protected_by(input logic [LineAddrW-1:0] line);
    for (int t = 0; t < Threads; t++) begin
      if (sp_protect[t].valid && sp_protect[t].line == line) return t;
    end
    return -1;
  endfunction

  // Count LRs that ended without a reservation while an older one of their thread stood, and
  // blocks that an MSHR target ending without a write cleared (a CBO, or a store dropped by a
  // fill error)
  int unsigned lr_unset_over_older;
  int unsigned blocks_ended_by_mshr;

  always @(posedge clk) begin
    if (!rst_n) begin
      lr_unset_over_older <= 0;
      blocks_ended_by_mshr <= 0;
    end else begin
      if (u_dut.done.valid && (u_dut.done.kind == AU_LR) && !u_dut.done.set_resv
          && u_dut.resv[u_dut.done.thread].valid) begin
        lr_unset_over_older <= lr_unset_over_older + 1;
      end
      if (mf_lr_end_in.valid && u_dut.resv[mf_lr_end_in.thread].valid) begin
        lr_unset_over_older <= lr_unset_over_older + 1;
      end
      for (int u = 0; u < Threads; u++) begin
        if (block[u].valid && mf_write_in.valid && !mf_write_in.wrote
            && (mf_write_in.line == block[u].line)
            && u_dut.u_window.block_replay[u][mf_write_in.thread]) begin
          blocks_ended_by_mshr <= blocks_ended_by_mshr + 1;
        end
      end
    end
  end

  `include "tb_amo_tests.svh"

  initial begin
    string test;
    passed = 0;
    failed = 0;
    cycle  = 0;
    cfg    = '0;
    cfg.lrsc_window = 16'd128;
    if (!$value$plusargs("test=%s", test)) test = "all";
    reset_dut();
    run_tests(test);
    step(4);
    check(expected.size() == 0, $sformatf("%0d expected completions never came",
                                          expected.size()));
    $display("tb_amo: %0d completions", completions);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_amo: failures");
    $finish;
  end

endmodule
