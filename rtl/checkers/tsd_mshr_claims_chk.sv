// Install claim checker

module tsd_mshr_claims_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned ClaimLimit = 32
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic [Mshrs-1:0][QueueSlots+SbEntries-1:0]             holder_i,
    input logic [Mshrs-1:0][$clog2(ClaimLimit + 1)-1:0]           timer_i,
    input logic [Mshrs-1:0][LineAddrW-1:0]                        line_i,
    input logic [QueueSlots+SbEntries-1:0]                        kept_i,
    input logic [QueueSlots+SbEntries-1:0][LineAddrW-1:0]         kept_line_i,
    input logic [Mshrs-1:0][QueueSlots+SbEntries-1:0]             holder_d_i,
    input logic [QueueSlots+SbEntries-1:0]                        member_i,
    input logic [QueueSlots+SbEntries-1:0][QueueSlots+SbEntries-1:0] older_i,
    input logic [QueueSlots+SbEntries-1:0][QueueSlots+SbEntries-1:0] older_d_i,
    input l1_install_t                                            install_i,
    input logic [QueueSlots+SbEntries-1:0]                        result_slot_i,
    input logic                                                   result_done_i,
    input tp_cp_result_t                                          cp_result_i,
    input tp_sb_result_t                                          sb_result_i,
    input logic [QueueSlots-1:0]                                  blocked_i
);

  localparam int unsigned Slots = QueueSlots + SbEntries;

  logic [Slots-1:0] holder_any;
  logic [Slots-1:0] crowded;
  logic [Slots-1:0] passed_over;
  logic [Slots-1:0] disordered;

  // Count the waiters of one line as the response-time bound does
  if (tsd_bus_fabric_bound_pkg::LineWaiters != QueueSlots + SbEntries) begin : gen_size
    $error("tsd_mshr_claims_chk: the bound counts %0d waiters a line, the L1 has %0d",
           tsd_bus_fabric_bound_pkg::LineWaiters, QueueSlots + SbEntries);
  end

  // Keep a claim no longer than its limit
  for (genvar m = 0; m < Mshrs; m++) begin : gen_claim
    a_claim_timed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (holder_i[m] != '0) |-> (timer_i[m] != '0) && (timer_i[m] <= ClaimLimit))
    else $error("tsd_mshr_claims_chk: claim %0d without a running limit", m);

    // Hand out no claim while no install is valid
    a_idle_install :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !install_i.valid |-> ((holder_d_i[m] & ~holder_i[m]) == '0))
    else $error("tsd_mshr_claims_chk: claim %0d handed out without a valid install", m);
  end

  // Keep a kept holder out of every claim, since it already holds its line
  always_comb begin
    holder_any = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_any = holder_any | holder_i[m];
    end
  end

  // Keep a holder whose pass replays, unless it is held behind an older request of its thread
  // or waits for the store buffer
  logic [Slots-1:0] replay_keep;
  logic [Slots-1:0] replay_keep_q;

  always_comb begin
    logic replay;
    replay = (cp_result_i.valid && (cp_result_i.outcome == OUT_REPLAY)
              && (cp_result_i.wait_on != WAIT_SB))
          || (!cp_result_i.valid && sb_result_i.valid && (sb_result_i.outcome == OUT_REPLAY)
              && (sb_result_i.wait_on != WAIT_SB));
    replay_keep = replay ? (result_slot_i & (holder_any | kept_i)
                            & ~{{SbEntries{1'b0}}, blocked_i}) : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_keep_q <= '0;
    end else begin
      replay_keep_q <= replay_keep;
    end
  end

  a_replay_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (replay_keep_q & ~kept_i) == '0)
  else $error("tsd_mshr_claims_chk: holders %h replayed and were not kept", replay_keep_q & ~kept_i);

  a_kept_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kept_i & holder_any) == '0)
  else $error("tsd_mshr_claims_chk: kept holders %h also hold a claim", kept_i & holder_any);

  // Keep no more holders on one line than an MSHR takes targets, so that they all fit in the
  // line's next MSHR
  always_comb begin
    for (int unsigned i = 0; i < Slots; i++) begin
      logic [LineAddrW-1:0] line;
      logic                 holds;
      int unsigned          count;
      holds = kept_i[i];
      line  = kept_line_i[i];
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (holder_i[m][i]) begin
          holds = 1'b1;
          line  = line_i[m];
        end
      end
      count = 0;
      for (int unsigned k = 0; k < Slots; k++) begin
        logic same;
        same = kept_i[k] && (kept_line_i[k] == line);
        for (int unsigned m = 0; m < Mshrs; m++) begin
          if (holder_i[m][k] && (line_i[m] == line)) begin
            same = 1'b1;
          end
        end
        count += same;
      end
      crowded[i] = holds && (count > MshrTargets);
    end
  end

  a_holders_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) crowded == '0)
  else $error("tsd_mshr_claims_chk: holders %h share a line with more than %0d holders", crowded,
              MshrTargets);

  // Keep the install order a strict total order of its members, in which no member gains an
  // elder, so that a waiter only moves up
  always_comb begin
    disordered = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      if (member_i[i]) begin
        if (older_i[i][i] || ((older_d_i[i] & ~older_i[i]) != '0)) begin
          disordered[i] = 1'b1;
        end
        for (int unsigned j = 0; j < Slots; j++) begin
          if (member_i[j] && (i != j)) begin
            if (older_i[i][j] == older_i[j][i]) begin
              disordered[i] = 1'b1;
            end
            if (older_i[i][j] && ((older_i[j] & member_i & ~older_i[i]) != '0)) begin
              disordered[i] = 1'b1;
            end
          end
        end
      end
    end
  end

  a_order_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) disordered == '0)
  else $error("tsd_mshr_claims_chk: install order of members %h is not total and fixed", disordered);

  // Hand an install's claims to the oldest waiters of its line. A waiter in the order on the line
  // goes without a claim only when the claims of waiters older than it, with the line's holders,
  // fill an MSHR, or when a kept holder stops every new claim. The holders of the installing
  // MSHR count among the line's holders.
  always_comb begin
    logic [Slots-1:0] on_line;
    logic [Slots-1:0] held;
    logic [Slots-1:0] claimed;
    logic             kept_on_line;
    passed_over  = '0;
    kept_on_line = 1'b0;
    claimed      = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      on_line[i] = kept_line_i[i] == install_i.line;
      held[i]    = kept_i[i] && on_line[i];
      if (held[i]) begin
        kept_on_line = 1'b1;
      end
      for (int unsigned m = 0; m < Mshrs; m++) begin
        if (holder_i[m][i] && (line_i[m] == install_i.line)) begin
          held[i] = 1'b1;
        end
      end
    end
    for (int unsigned m = 0; m < Mshrs; m++) begin
      if (install_i.idx == MshrW'(m)) begin
        claimed = holder_d_i[m];
      end
    end
    if (install_i.valid && !kept_on_line) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (member_i[i] && on_line[i] && !held[i] && !claimed[i]
            && !(result_done_i && result_slot_i[i])
            && (($countones(claimed & ~held & member_i & older_i[i]) + $countones(held))
                < MshrTargets)) begin
          passed_over[i] = 1'b1;
        end
      end
    end
  end

  a_install_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over == '0)
  else $error("tsd_mshr_claims_chk: install of MSHR %0d passed over waiters %h of its line",
              install_i.idx, passed_over);

endmodule
