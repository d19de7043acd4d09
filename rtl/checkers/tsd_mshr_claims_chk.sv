// Install claim checker

module tsd_mshr_claims_chk
  import tsd_pkg::*;
  import tsd_pipe_pkg::*;
#(
    parameter int unsigned ClaimLimit = 32
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic [Mshrs-1:0][QueueSlots+SbEntries-1:0]             holder_i,
    input logic [Mshrs-1:0][$clog2(ClaimLimit + 1)-1:0]           timer_i
);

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
  end

endmodule
