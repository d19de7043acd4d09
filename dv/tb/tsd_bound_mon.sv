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
    input logic          [     Slots-1:0] claim_kept_i,
    input logic          [     Slots-1:0] claim_wake_i,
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
  int unsigned refusal_count[Slots];
  logic [Slots-1:0] kept_last = '0;
  longint      install_gen[Mshrs];
  int unsigned ahead[BusEntries];
  bit          killed[BusEntries];
  int unsigned overtaken[Waiters];

  // Count the installs and MSHR waits of each request over its whole life, whatever results come
  // between them, and hold every request to the bound's counts in every test. A pass that comes
  // back early and waits again for the same install counts once, and an MSHR wait starts when a
  // refused pass joins the waiter order.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (install_count[s]) begin
        install_count[s] = 0;
        install_last[s]  = -1;
        refusal_count[s] = 0;
      end
      foreach (install_gen[m]) install_gen[m] = 0;
    end else begin
      int slot;
      bit install;
      bit refusal;
      bit done;
      refusal = 1'b0;
      slot = -1;
      if (tp_cp_result_s2_i.valid) begin
        slot = {tp_cp_result_s2_i.thread, tp_cp_result_s2_i.idx};
        install = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
               && (tp_cp_result_s2_i.wait_on == WAIT_INSTALL);
        refusal = (tp_cp_result_s2_i.outcome == OUT_REPLAY)
               && (tp_cp_result_s2_i.wait_on == WAIT_MSHR_FREE);
        done = tp_cp_result_s2_i.outcome != OUT_REPLAY;
      end else if (tp_sb_result_s2_i.valid) begin
        slot = QueueSlots + tp_sb_result_s2_i.idx;
        install = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
               && (tp_sb_result_s2_i.wait_on == WAIT_INSTALL);
        refusal = (tp_sb_result_s2_i.outcome == OUT_REPLAY)
               && (tp_sb_result_s2_i.wait_on == WAIT_MSHR_FREE);
        done = tp_sb_result_s2_i.outcome != OUT_REPLAY;
      end
      if (slot >= 0) begin
        longint key;
        key = install_gen[s2_mshr_idx_i] * Mshrs + s2_mshr_idx_i;
        if (install && (key != install_last[slot])) begin
          install_waits[agent_i]++;
          if (install_count[slot] > 0) install_rewaits[agent_i]++;
          if (refusal_count[slot] > 0) chain_rewaits[agent_i]++;
          install_count[slot]++;
          install_last[slot] = key;
          if (install_count[slot] > install_waits_most[agent_i])
            install_waits_most[agent_i] = install_count[slot];
          if (install_count[slot] > tsd_bus_fabric_bound_pkg::ChainInstallWaits)
            $error("bound: L1 %0d slot %0d waited for %0d installs, more than %0d", agent_i, slot,
                   install_count[slot], tsd_bus_fabric_bound_pkg::ChainInstallWaits);
        end
        if (refusal && !waiting_i[slot]) begin
          if (install_count[slot] > 0) chain_refusals[agent_i]++;
          refusal_count[slot]++;
          if (refusal_count[slot] > refusals_most[agent_i])
            refusals_most[agent_i] = refusal_count[slot];
          if (refusal_count[slot] > tsd_bus_fabric_bound_pkg::ChainMshrWaits)
            $error("bound: L1 %0d slot %0d was refused an MSHR %0d times, more than %0d", agent_i,
                   slot, refusal_count[slot], tsd_bus_fabric_bound_pkg::ChainMshrWaits);
        end
        if (done) begin
          install_count[slot] = 0;
          install_last[slot]  = -1;
          refusal_count[slot] = 0;
        end
      end
      if (held_off_s2_i) install_held_off[agent_i]++;
      if (install_i.valid) begin
        install_claims[agent_i] += $countones(claim_holder_i[install_i.idx]);
        install_gen[install_i.idx]++;
      end
      claims_kept[agent_i] += $countones(claim_kept_i & ~kept_last);
      // A wake of every slot is a claim given up, not an allocation on a kept line
      if (claim_wake_i != '1) claim_wakes[agent_i] += $countones(claim_wake_i & claim_kept_i);
      kept_last = claim_kept_i;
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
