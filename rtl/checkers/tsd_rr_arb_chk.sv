// Round-robin arbiter checker

module tsd_rr_arb_chk #(
  parameter int unsigned N = 4
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic [N-1:0] req_i,
  input logic [N-1:0] prio_i,
  input logic [N-1:0] gnt_o,
  input logic         accept_i
);

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0]            prio_req;
  logic [N-1:0]            candidate;
  logic                    accepted;
  logic [N-1:0][WaitW-1:0] wait_q;

  assign prio_req = req_i & prio_i;
  assign accepted = accept_i && (gnt_o != '0);

  // A requester is a candidate when its class is the one being served
  assign candidate = (prio_req != '0) ? prio_req : req_i;

  // Count accepted grants to others while a requester stays a candidate. A grant taken while
  // it is not a candidate moves the pointer freely, so the count starts again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (accepted) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!candidate[i] || gnt_o[i]) begin
          wait_q[i] <= '0;
        end else if (wait_q[i] != WaitW'(N)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i]) begin
          wait_q[i] <= '0;
        end
      end
    end
  end

  // Grant is one-hot and known
  a_onehot : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(gnt_o) && $onehot0(gnt_o)
  ) else $error("tsd_rr_arb_chk: grant %b is not one-hot", gnt_o);

  // Grant only to a requester
  a_gnt_requested : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (gnt_o & ~req_i) == '0
  ) else $error("tsd_rr_arb_chk: grant %b without request %b", gnt_o, req_i);

  // Grant whenever someone requests
  a_work_conserving : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (req_i != '0) |-> (gnt_o != '0)
  ) else $error("tsd_rr_arb_chk: requests %b got no grant", req_i);

  // Priority requesters win first
  a_prio_first : assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (prio_req != '0) |-> ((gnt_o & ~prio_req) == '0)
  ) else $error("tsd_rr_arb_chk: grant %b passed priority requests %b", gnt_o, prio_req);

  // No candidate waits N accepted grants
  for (genvar i = 0; i < N; i++) begin : gen_starve
    a_no_starvation : assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      wait_q[i] < WaitW'(N)
    ) else $error("tsd_rr_arb_chk: requester %0d passed over %0d times", i, wait_q[i]);
  end

endmodule
