// L1 bound wait monitor

module tsd_bound_mon
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_dv_pkg::*;
#(
    parameter int unsigned Slots   = QueueSlots + SbEntries,
    parameter int unsigned Waiters = Slots + 1
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic          [      AgentW-1:0] agent_i,
    input tp_cp_result_t                    tp_cp_result_s2_i,
    input tp_sb_result_t                    tp_sb_result_s2_i,
    input logic                             held_off_s2_i,
    input logic          [     MshrW-1:0] s2_mshr_idx_i,
    input l1_install_t                      install_i,
    input logic          [Mshrs-1:0][Slots-1:0] claim_holder_i,
    input bus_commit_t                      bus_l1_commit_i,
    input logic          [  BusEntries-1:0] entry_waiting_i,
    input logic          [  BusEntries-1:0] entry_granted_i,
    input logic          [     Waiters-1:0] waiting_i,
    input logic          [     Waiters-1:0] passed_i,
    input logic                             lapse_end_i,
    input l1_alloc_t                        tp_mf_alloc_s2_i
);

  int unsigned install_count[Slots];
  longint      install_last[Slots];
  longint      install_gen[Mshrs];
  int unsigned ahead[BusEntries];
  bit          killed[BusEntries];
  int unsigned overtaken[Waiters];

  // Count the installs each request waits for in a row. Any other result ends the run, since a
  // request that comes back held behind an older request of its thread, or that finishes, gives
  // up its claim. A pass that comes back early and waits again for the same install counts once.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (install_count[s]) begin
        install_count[s] = 0;
        install_last[s]  = -1;
      end
      foreach (install_gen[m]) install_gen[m] = 0;
    end else begin
      int slot;
      bit install;
      bit done;
      slot = -1;
      if (tp_cp_result_s2_i.valid) begin
        slot = {tp_cp_result_s2_i.thread, tp_cp_result_s2_i.idx};
        install = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
               && (tp_cp_result_s2_i.wait_on == WAIT_INSTALL);
        done = !install;
      end else if (tp_sb_result_s2_i.valid) begin
        slot = QueueSlots + tp_sb_result_s2_i.idx;
        install = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
               && (tp_sb_result_s2_i.wait_on == WAIT_INSTALL);
        done = !install;
      end
      if (slot >= 0) begin
        longint key;
        key = install_gen[s2_mshr_idx_i] * Mshrs + s2_mshr_idx_i;
        if (install && (key != install_last[slot])) begin
          install_waits[agent_i]++;
          if (install_count[slot] > 0) install_rewaits[agent_i]++;
          install_count[slot]++;
          install_last[slot] = key;
          if (install_count[slot] > install_waits_most[agent_i])
            install_waits_most[agent_i] = install_count[slot];
        end else if (done) begin
          install_count[slot] = 0;
          install_last[slot]  = -1;
        end
      end
      if (held_off_s2_i) install_held_off[agent_i]++;
      if (install_i.valid) begin
        install_claims[agent_i] += $countones(claim_holder_i[install_i.idx]);
        install_gen[install_i.idx]++;
      end
    end
  end

  // Count own kills and the grants of other entries while a killed entry waits
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (ahead[e]) begin
        ahead[e]  = 0;
        killed[e] = 1'b0;
      end
    end else begin
      if (bus_l1_commit_i.valid && bus_l1_commit_i.killed && (bus_l1_commit_i.src == agent_i)) begin
        bus_kills[agent_i]++;
        killed[bus_l1_commit_i.src_tag] = 1'b1;
      end
      foreach (ahead[e]) begin
        if (!entry_waiting_i[e]) begin
          if (entry_granted_i[e]) begin
            if (killed[e] && (ahead[e] > 0)) bus_retries_behind[agent_i]++;
            killed[e] = 1'b0;
          end
          ahead[e] = 0;
        end else if (entry_granted_i != '0) begin
          ahead[e]++;
          if (ahead[e] > bus_ahead_most[agent_i]) bus_ahead_most[agent_i] = ahead[e];
        end
      end
    end
  end

  function automatic int result_slot();
    if (tp_cp_result_s2_i.valid) return {tp_cp_result_s2_i.thread, tp_cp_result_s2_i.idx};
    if (tp_sb_result_s2_i.valid) return QueueSlots + tp_sb_result_s2_i.idx;
    return Slots;
  endfunction

  // Count refused passes, waiters passed over, and the MSHRs others take while one waits
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (overtaken[w]) overtaken[w] = 0;
    end else begin
      if ((tp_cp_result_s2_i.valid && (tp_cp_result_s2_i.outcome == OUT_REPLAY)
           && (tp_cp_result_s2_i.wait_on == WAIT_MSHR_FREE))
          || (tp_sb_result_s2_i.valid && (tp_sb_result_s2_i.outcome == OUT_REPLAY)
              && (tp_sb_result_s2_i.wait_on == WAIT_MSHR_FREE))) begin
        mshr_waits[agent_i]++;
      end
      if (lapse_end_i) mshr_passovers[agent_i]++;
      foreach (overtaken[w]) begin
        if (!waiting_i[w]) begin
          overtaken[w] = 0;
        end else if (tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge && !passed_i[w]
                     && (w != result_slot())) begin
          overtaken[w]++;
          if (overtaken[w] > mshr_overtaken_most[agent_i]) mshr_overtaken_most[agent_i] = overtaken[w];
        end
      end
    end
  end

endmodule
