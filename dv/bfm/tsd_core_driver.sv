// Core request channel driver

module tsd_core_driver
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
#(
    parameter int unsigned CoreIndex = 0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic      [ThreadsPerCore-1:0] l1_core_req_ready_i,
    input  logic                           l1_core_rsp_valid_i,
    input  core_rsp_t                      l1_core_rsp_i,
    output logic                           core_l1_req_valid_o,
    output core_req_t                      core_l1_req_o,
    output logic      [              63:0] accepted_o
);

  logic        [ThreadsPerCore-1:0] offer_valid;
  core_req_t   [ThreadsPerCore-1:0] offer;
  logic        [ThreadsPerCore-1:0] taken;
  int unsigned                      last_thread;

  // Thread sources
  for (genvar thread = 0; thread < ThreadsPerCore; thread++) begin : g_thread
    assign taken[thread] = core_l1_req_valid_o && l1_core_req_ready_i[thread] &&
        (core_l1_req_o.thread == ThreadW'(thread));

    tsd_thread_bfm #(
        .CoreIndex  (CoreIndex),
        .ThreadIndex(thread)
    ) u_thread (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .taken_i      (taken[thread]),
        .rsp_valid_i  (l1_core_rsp_valid_i),
        .rsp_i        (l1_core_rsp_i),
        .offer_valid_o(offer_valid[thread]),
        .offer_o      (offer[thread])
    );
  end

  // Count accepted requests
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_o <= '0;
    end else if (|taken) begin
      accepted_o <= accepted_o + 1;
      accepted[CoreIndex]++;
    end
  end

  // Pick a ready thread round robin in the middle of the cycle
  initial begin
    core_l1_req_valid_o = 1'b0;
    core_l1_req_o = '0;
    last_thread = ThreadsPerCore - 1;
    forever begin
      @(negedge clk_i);
      core_l1_req_valid_o = 1'b0;
      for (int step = 1; step <= ThreadsPerCore; step++) begin
        int unsigned thread;
        thread = (last_thread + step) % ThreadsPerCore;
        if (offer_valid[thread] && l1_core_req_ready_i[thread]) begin
          core_l1_req_valid_o = 1'b1;
          core_l1_req_o = offer[thread];
          last_thread = thread;
          break;
        end
      end
      // Present a request to a thread that is not ready, which the port must not take
      if (!core_l1_req_valid_o && drive_unready) begin
        for (int thread = 0; thread < ThreadsPerCore; thread++) begin
          if (offer_valid[thread]) begin
            core_l1_req_valid_o = 1'b1;
            core_l1_req_o = offer[thread];
            break;
          end
        end
      end
      if (!core_l1_req_valid_o) begin
        core_l1_req_o = '0;
        if (offer_valid != '0) blocked_cycles[CoreIndex]++;
        else idle_cycles[CoreIndex]++;
      end
    end
  end

endmodule
