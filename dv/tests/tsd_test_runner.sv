// Top-level test sequences

module tsd_test_runner
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_merge_pkg::*;
  import tsd_stim_pkg::*;
#(
    parameter int unsigned NumCores = 2
) (
    input  logic                  clk_i,
    output logic                  rst_no,
    output logic                  apb_psel_o,
    output logic                  apb_penable_o,
    output logic                  apb_pwrite_o,
    output logic [  ApbAddrW-1:0] apb_paddr_o,
    output logic [  ApbDataW-1:0] apb_pwdata_o,
    output logic [ApbDataW/8-1:0] apb_pstrb_o,
    output logic [           2:0] apb_pprot_o,
    input  logic [  ApbDataW-1:0] apb_prdata_i,
    input  logic                  apb_pready_i,
    input  logic                  apb_pslverr_i,
    input  logic                  irq_i
);

  localparam int unsigned Threads = NumCores * ThreadsPerCore;

  string test_name;
  int unsigned ops;
  int unsigned directed_fails;
  longint reset_release_cycle;

  tsd_apb_master u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_no),
      .psel_o   (apb_psel_o),
      .penable_o(apb_penable_o),
      .pwrite_o (apb_pwrite_o),
      .paddr_o  (apb_paddr_o),
      .pwdata_o (apb_pwdata_o),
      .pstrb_o  (apb_pstrb_o),
      .pprot_o  (apb_pprot_o),
      .prdata_i (apb_prdata_i),
      .pready_i (apb_pready_i),
      .pslverr_i(apb_pslverr_i)
  );

  // Shared helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  function automatic bit all_idle();
    for (int gid = 0; gid < Threads; gid++) begin
      if ((script[gid].size() > 0) || (random_left[gid] > 0) || thread_has_item[gid] ||
          (thread_outstanding[gid] > 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(string what);
    last_activity = cycle;
    while (!all_idle()) begin
      @(posedge clk_i);
      if (cycle - last_activity > watchdog_cycles) begin
        $fatal(1, "[%0d] watchdog: %s: no request taken and no response for %0d cycles", cycle,
               what, watchdog_cycles);
      end
    end
    @(posedge clk_i);
  endtask

  task automatic reset_block(int unsigned count);
    @(negedge clk_i);
    rst_no = 1'b0;
    wait_cycles(count);
    @(negedge clk_i);
    rst_no = 1'b1;
    reset_release_cycle = cycle + 1;
  endtask

  function automatic void expect_true(bit condition, string text);
    checks++;
    if (!condition) begin
      directed_fails++;
      fail(text);
    end
  endfunction

  // Every thread fences so that every buffered store performs before the final checks
  task automatic finish_test();
    wait_idle("traffic");
    for (int gid = 0; gid < Threads; gid++) begin
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_fence(4'b0011, 4'b0011));
    end
    wait_idle("final fences");
    report_merges();
    report_rsv_gone();
    end_requested = 1'b1;
    wait (end_done);
    $display("test %s: %0d errors, %0d checks, %0d AXI reads, %0d AXI writes", test_name, errors,
             checks, axi_reads, axi_writes);
    $display("%0d passed, %0d failed", checks, errors);
    if (errors > 0) $error("test %s failed", test_name);
    $finish;
  endtask

  function automatic longint unsigned line_addr(longint unsigned line, int unsigned word = 0);
    return line * LineBytes + word * 8;
  endfunction

  // Line number of the k-th line that maps to the given set
  function automatic longint unsigned set_line(longint unsigned base, int unsigned set,
                                               int unsigned way);
    return (base >> OffsetW) + way * Sets + set;
  endfunction

  function automatic void start_random(int unsigned count);
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenMix;
      random_left[gid] = count;
    end
  endfunction

  `include "tsd_register_tests.svh"

  // Directed smoke: each thread writes and reads back words of every size
  task automatic test_smoke();
    for (int gid = 0; gid < Threads; gid++) begin
      int unsigned core;
      int unsigned thread;
      longint unsigned line;
      core   = gid / ThreadsPerCore;
      thread = gid % ThreadsPerCore;
      line   = (PrivateBase >> OffsetW) + gid * 4096;
      for (int size = 1; size <= 8; size *= 2) begin
        for (int offset = 0; offset < 8; offset += size) begin
          push_script(
              core, thread, make_req(
              OP_STORE, line_addr(line, size) + offset, be_of(size, offset), stim_dword(StreamTest)));
          push_script(core, thread, make_req(
                      OP_LOAD, line_addr(line, size) + offset, be_of(size, offset), '0));
        end
      end
      push_script(core, thread, make_fence(4'b0011, 4'b0011));
      push_script(core, thread, make_req(OP_LOAD, line_addr(SharedBase >> OffsetW), 8'hff, '0));
      push_script(core, thread, make_req(
                  OP_STORE, line_addr(SharedBase >> OffsetW, thread), 8'hff, stim_dword(StreamTest)));
      push_script(core, thread, make_req(
                  OP_LOAD, line_addr(SharedBase >> OffsetW, 3 - thread), 8'hff, '0));
    end
  endtask

  // Latency from acceptance to response of the only request in the event log
  function automatic longint logged_latency();
    longint accepted_at;
    longint answered_at;
    accepted_at = -1;
    answered_at = -1;
    foreach (event_log[index]) begin
      if (event_log[index].kind == LogAccept) accepted_at = event_log[index].cycle;
      if (event_log[index].kind == LogResponse) answered_at = event_log[index].cycle;
    end
    return answered_at - accepted_at;
  endfunction

  // A load hit to an idle thread answers in 3 cycles, a store needing no older response in 14
  task automatic check_idle_latency();
    log_events = 1'b1;
    for (int gid = 0; gid < Threads; gid++) begin
      longint unsigned line;
      longint latency;
      line = warm_line(gid, 7);
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                  OP_LOAD, line_addr(line, 0), 8'hff, '0), 0, 1'b1);
      wait_idle("load miss");
      event_log.delete();
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                  OP_LOAD, line_addr(line, 2), 8'hff, '0), 0, 1'b1);
      wait_idle("idle load hit");
      latency = logged_latency();
      expect_true(latency == 3, $sformatf(
                  "load hit of thread %0d took %0d cycles, not 3", gid, latency));
      event_log.delete();
      push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                  OP_STORE, line_addr(line, 6), 8'hff, stim_dword(StreamTest)), 0, 1'b1);
      wait_idle("idle store");
      latency = logged_latency();
      expect_true((latency > 0) && (latency <= 14), $sformatf(
                  "store of thread %0d was acknowledged after %0d cycles", gid, latency));
    end
    $display("smoke: idle load hits answered in 3 cycles, idle stores within 14");
    log_events = 1'b0;
  endtask

  // Malformed requests get an error and change nothing
  task automatic test_bad_be();
    mix_bad_pct = 10;
    start_random(ops);
  endtask

  // Poisoned words come back with POISON status
  task automatic test_poison();
    for (int gid = 0; gid < Threads; gid++) begin
      longint unsigned line;
      line = (PoisonBase >> OffsetW) + gid;
      for (int word = 0; word < WordsPerLine; word += 3) begin
        push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                    OP_LOAD, line_addr(line, word), 8'hff, '0));
      end
    end
    wait_idle("loads of a poisoned region");

    // Poison survives a write-back of its line, and a store of the whole word clears it
    for (int round = 0; round < 4; round++) begin
      longint unsigned line;
      line = set_line(PrivateBase + 64'h0100_0000, 30 + round, 0);
      poison_word(line * WordsPerLine + 2);
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0));
      push_script(0, 0, make_req(OP_LOAD, line_addr(line, 0), 8'hff, '0));
      push_script(0, 0, make_req(OP_STORE, line_addr(line, 5), 8'hff, stim_dword(StreamTest)));
      if (round[0]) begin
        push_script(0, 0, make_req(OP_STORE, line_addr(line, 2), 8'hff, stim_dword(StreamTest)));
      end
      push_script(0, 0, make_fence(4'b0011, 4'b0011));
      wait_idle("dirty a poisoned line");
      for (int way = 1; way <= Ways; way++) begin
        push_script(0, 1, make_req(OP_LOAD, line_addr(set_line(SetBase, 30 + round, way)), 8'hff, '0
                    ));
      end
      wait_idle("evict it");
      wait_cycles(100);
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0));
      push_script(1, 0, make_req(OP_LOAD, line_addr(line, 5), 8'hff, '0));
      push_script(0, 2, make_req(OP_LOAD, line_addr(line, 2), 8'hff, '0));
      wait_idle("reload the poisoned line");
    end

    // An LR that reads a poisoned word sets no reservation, so the SC right behind it fails
    atomics_built = 1'b1;
    log_events = 1'b1;
    for (int core = 0; core < NumCores; core++) begin
      longint unsigned line;
      logic [63:0] data;
      rsp_status_e status;
      bit found;
      line = (PoisonBase >> OffsetW) + 64 + core;
      event_log.delete();
      push_script(core, 1, make_req(OP_LR, line_addr(line, 1), 8'hff, '0));
      push_script(core, 1, make_req(OP_SC, line_addr(line, 1), 8'hff, stim_dword(StreamTest)));
      wait_idle("LR and SC on a poisoned word");
      found = find_response(core * ThreadsPerCore + 1, OP_LR, line, data, status);
      expect_true(found && (status == RSP_POISON), $sformatf(
                  "the LR of core %0d on a poisoned word answered %s", core, status.name()));
      found = find_response(core * ThreadsPerCore + 1, OP_SC, line, data, status);
      expect_true(
          found && (status == RSP_OKAY) && (data == 64'd1), $sformatf(
          "the SC of core %0d behind a poisoned LR answered 0x%0x %s", core, data, status.name()));
    end
    log_events = 1'b0;
    atomics_built = 1'b0;
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_mid();
    logic [ApbDataW-1:0] data;
    logic slverr;
    start_random(ops);
    for (int round = 0; round < 3; round++) begin
      int unsigned length;
      wait_cycles(300 + stim_range(StreamTest, 400));
      $display("[%0d] reset %0d asserted with %0d requests outstanding", cycle, round,
               thread_outstanding.sum());
      length = 4 + stim_range(StreamTest, 10);
      fork
        reset_block(length);
        begin
          // Offer a load on every thread from the first cycle after the release
          wait_cycles(2);
          for (int gid = 0; gid < Threads; gid++) begin
            dv_req_t item;
            item = empty_item();
            item.core = gid / ThreadsPerCore;
            item.thread = gid % ThreadsPerCore;
            item.req =
                make_req(OP_LOAD, line_addr((SharedBase >> OffsetW) + gid % 2, gid % 8), 8'hff, '0);
            item.req.thread = ThreadW'(gid % ThreadsPerCore);
            script[gid].push_front(item);
            first_accept[gid] = -1;
          end
          drive_unready = 1'b1;
        end
        begin
          wait_cycles(1);
          u_apb.read_reg('0, data, slverr);
        end
      join
      wait_cycles(40 + (build_l2 ? l2_sweep_cycles : 0));
      drive_unready = 1'b0;
      expect_true(
          !slverr && (data == header("TSD_ID_VALUE")), $sformatf(
          "the APB read of ID offered in reset %0d answered 0x%08x slverr %0d", round, data, slverr
          ));
      for (int gid = 0; gid < Threads; gid++) begin
        expect_true(first_accept[gid] >= reset_release_cycle, $sformatf(
                    "thread %0d took no request within the wait after the reset", gid));
      end
      $display("[%0d] reset %0d released at cycle %0d, first request taken at cycle %0d", cycle,
               round, reset_release_cycle, first_accept[0]);
    end
  endtask

  // Accept rate of each L1 under a hit-dominated mix with misses outstanding
  task automatic test_perf_accept();
    longint unsigned start_count[MaxCores];
    longint unsigned miss_sum[MaxCores];
    longint unsigned start_idle[MaxCores];
    longint unsigned start_blocked[MaxCores];
    longint start_cycle;
    int unsigned window;
    axi_fixed = 1'b1;
    window = 8000;
    for (int gid = 0; gid < Threads; gid++) begin
      for (int line = 0; line < 8; line++) begin
        push_script(gid / ThreadsPerCore, gid % ThreadsPerCore, make_req(
                    OP_LOAD, warm_line(gid, line) * LineBytes, 8'hff, '0));
      end
    end
    wait_idle("warm-up");
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenHits;
      random_left[gid] = 1_000_000;
    end
    wait_cycles(300);
    start_cycle = cycle;
    for (int core = 0; core < NumCores; core++) begin
      start_count[core] = accepted[core];
      start_idle[core] = idle_cycles[core];
      start_blocked[core] = blocked_cycles[core];
      miss_sum[core] = 0;
    end
    repeat (window) begin
      @(posedge clk_i);
      for (int core = 0; core < NumCores; core++) miss_sum[core] += stream_outstanding[core];
    end
    for (int core = 0; core < NumCores; core++) begin
      real rate;
      rate = real'(accepted[core] - start_count[core]) / real'(cycle - start_cycle);
      $display("%s", $sformatf({"perf: L1 %0d accepts %0.3f requests per cycle (target 0.9) ",
                                "with %0.1f misses outstanding on average"}, core, rate,
                                 real'(miss_sum[core]) / real'(window)));
      $display("%s", $sformatf({"perf: L1 %0d idle for want of a request in %0d cycles, ",
                                "every offering thread not ready in %0d"}, core,
                                 idle_cycles[core] - start_idle[core],
                                 blocked_cycles[core] - start_blocked[core]));
      expect_true(rate >= 0.9, $sformatf("L1 %0d accept rate %0.3f is below 0.9", core, rate));
    end
    $display("perf: %0d AXI reads in %0d cycles", axi_reads, window);
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
  endtask

  // Response channel use with every core streaming distinct read misses
  task automatic test_perf_stream();
    longint unsigned start_beats;
    longint start_cycle;
    int unsigned window;
    real busy;
    axi_fixed = 1'b1;
    window = 4000;
    if (build_l2) stream_skew = 1024 / Threads;
    for (int gid = 0; gid < Threads; gid++) begin
      gen_mode[gid] = GenStream;
      random_left[gid] = 1_000_000;
    end
    wait_cycles(600);
    start_cycle = cycle;
    start_beats = beats_seen;
    perf_window = 1'b1;
    wait_cycles(window);
    perf_window = 1'b0;
    busy = real'(beats_seen - start_beats) / real'(cycle - start_cycle);
    $display("perf: response channel busy %0.1f%% with %0d cores streaming (target 85%%)",
             busy * 100.0, NumCores);
    expect_true(busy >= 0.85, $sformatf("response channel busy %0.1f%% is below 85%%", busy * 100.0
                ));
    for (int gid = 0; gid < Threads; gid++) random_left[gid] = 0;
  endtask

  `include "tsd_corner_tests.svh"
  `include "tsd_review_tests.svh"
  `include "tsd_atomics_tests.svh"
  `include "tsd_l2_tests.svh"
  `include "tsd_ecc_tests.svh"
  `include "tsd_maint_tests.svh"
  `include "tsd_wait_tests.svh"
  `include "tsd_cover_tests.svh"
  `include "tsd_bound_tests.svh"
  `include "tsd_case_tests.svh"
  `include "tsd_presence_tests.svh"

  // Test selection
  initial begin
    // Start high and fall before the first clock edge, so asynchronous resets see an edge
    rst_no = 1'b1;
    #1 rst_no = 1'b0;
    reset_release_cycle = 0;
    directed_fails = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("ops=%d", ops)) ops = 400;
    void'($value$plusargs("rsp_bound=%d", rsp_bound));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("store_pct=%d", mix_store_pct));
    void'($value$plusargs("shared_pct=%d", mix_shared_pct));
    void'($value$plusargs("set_pct=%d", mix_set_pct));
    void'($value$plusargs("error_pct=%d", mix_error_pct));
    void'($value$plusargs("axi_interleave=%d", axi_interleave));
    void'($value$plusargs("axi_fixed=%d", axi_fixed));
    void'($value$plusargs("atomics=%d", atomics_built));
    void'($value$plusargs("lock_pct=%d", mix_lock_pct));
    void'($value$plusargs("cbo=%d", mix_cbos));
    void'($value$plusargs("hit_misses=%d", hit_mix_misses));
    quiet = $test$plusargs("quiet");
    $display("test %s on %0d cores, %0d random requests per thread", test_name, NumCores, ops);
    wait_cycles(10);
    @(negedge clk_i);
    rst_no = 1'b1;
    reset_release_cycle = cycle + 1;
    wait_cycles(2);
    case (test_name)
      "smoke": begin
        test_smoke();
        wait_idle("smoke traffic");
        check_idle_latency();
      end
      "random": start_random(ops);
      "bad_be": test_bad_be();
      "fill_error_slverr": test_fill_error(SlvErrBase);
      "fill_error_decerr": test_fill_error(DecErrBase);
      "poison": test_poison();
      "reset_mid": test_reset_mid();
      "perf_accept": test_perf_accept();
      "perf_stream": test_perf_stream();
      "copyback_snoop": test_copyback_snoop();
      "load_merge": test_load_merge();
      "sc_upgrade_loses": test_sc_upgrade_loses();
      "atomics_merge": test_atomics_merge();
      "victim_kill": test_victim_kill();
      "transit_hit": test_transit_hit();
      "merge_full": test_merge_full();
      "merge_stores": test_merge_stores();
      "merge_store_granted": test_merge_store_granted();
      "merge_order": test_merge_order();
      "merge_snarf": test_merge_snarf();
      "registers": test_registers();
      "register_map": test_register_map();
      "cbo": test_cbo();
      "load_store_load_miss": test_load_store_load_miss();
      "store_error_fence": test_store_error_fence();
      "store_after_grant": test_store_after_grant();
      "rule3_supply_kill": test_rule3_supply_kill();
      "amo_after_store": test_amo_after_store();
      "release_after_miss": test_release_after_miss();
      "rcsc_order": test_rcsc_order();
      "amo_row": test_amo_row();
      "amo_vs_snoop": test_amo_vs_snoop();
      "lr_spin": test_lr_spin();
      "lrsc_window": test_lrsc_window();
      "upgrade_after_victim": test_upgrade_after_victim();
      "zero_then_unique": test_zero_then_unique();
      "store_vs_clean": test_store_vs_clean();
      "self_clean_full_wb": test_self_clean_full_wb();
      "own_cbo_resv": test_own_cbo_resv();
      "clean_stays_clean": test_clean_stays_clean();
      "release_after_error": test_release_after_error();
      "amo_functions": test_amo_functions();
      "amo_drop_rsp": test_amo_drop_rsp();
      "lrsc_timeout": test_lrsc_timeout();
      "lr_passed": test_lr_passed();
      "l2_hit_latency": test_l2_hit_latency();
      "perf_stream_binv": test_perf_stream_binv();
      "reset_binv": test_reset_binv();
      "cbo_dma": test_cbo_dma();
      "reset_sweep": test_reset_sweep();
      "ecc": test_ecc();
      "err_saturate": test_err_saturate();
      "cbo_poison": test_cbo_poison();
      "maint": test_maint();
      "maint_traffic": test_maint(1'b1);
      "maint_ops": test_maint_ops();
      "maint_reset": test_maint_reset();
      "maint_stream": test_maint_stream();
      "maint_miss_behind": test_maint_miss_behind();
      "maint_stale_tag": test_maint_stale_tag();
      "mem_wait": test_mem_wait();
      "mem_wait_write": test_mem_wait_write();
      "id_wait": test_id_wait();
      "id_full": test_id_full();
      "cover_fill_error_targets": test_cover_fill_error_targets();
      "cover_forward_older": test_cover_forward_older();
      "cover_window_kills": test_cover_window_kills();
      "cover_transient_races": test_cover_transient_races();
      "cover_reset_snarf": test_cover_reset_snarf();
      "cover_bypass_same_line": test_cover_bypass_same_line();
      "bound_install": test_bound_install();
      "bound_retry": test_bound_retry();
      "bound_mshr": test_bound_mshr();
      "bound_chain": test_bound_chain();
      "hot_line": test_hot_line();
      "supply_log": test_supply_log();
      "aq_sticky": test_aq_sticky();
      "upgrade_load": test_upgrade_load();
      "lr_lost": test_lr_lost();
      "window_cbo": test_window_cbo();
      "walk_idle": test_walk_idle();
      "presence_notice": test_presence_notice();
      "presence_refetch": test_presence_refetch();
      "presence_snarf": test_presence_snarf();
      "presence_fill": test_presence_fill();
      "presence_pipeline": test_presence_pipeline();
      "cbo_notice": test_cbo_notice();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    finish_test();
  end

endmodule
