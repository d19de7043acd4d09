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
    input logic [Mshrs-1:0][$clog2(ClaimLimit + 1)-1:0]           timer_i,
    input logic [Mshrs-1:0][LineAddrW-1:0]                        line_i,
    input logic [QueueSlots+SbEntries-1:0]                        kept_i,
    input logic [QueueSlots+SbEntries-1:0][LineAddrW-1:0]         kept_line_i
);

  localparam int unsigned Slots = QueueSlots + SbEntries;

  logic [Slots-1:0] holder_any;
  logic [Slots-1:0] crowded;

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

  // Keep a kept holder out of every claim, since it already holds its line
  always_comb begin
    holder_any = '0;
    for (int unsigned m = 0; m < Mshrs; m++) begin
      holder_any = holder_any | holder_i[m];
    end
  end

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

endmodule
