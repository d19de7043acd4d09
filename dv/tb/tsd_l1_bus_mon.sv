// L1 bus request and kill answer monitor

module tsd_l1_bus_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic       [AgentW-1:0] agent_i,
    input bus_req_t                l1_bus_req_i,
    input bus_snoop_t              bus_l1_snoop_i,
    input bus_sresp_t              l1_bus_sresp_i
);

  bus_snoop_t broadcast[TxnIds];
  bus_req_t   last_req;

  // Log each new request and each kill this L1 answers, with the broadcast it kills
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      last_req <= '0;
    end else begin
      if (bus_l1_snoop_i.valid) broadcast[bus_l1_snoop_i.tid] = bus_l1_snoop_i;
      if (l1_bus_req_i.valid && (!last_req.valid || (last_req.cmd != l1_bus_req_i.cmd) ||
                                 (last_req.line != l1_bus_req_i.line))) begin
        bus_commit_t request;
        request = '0;
        request.src = agent_i;
        request.src_tag = l1_bus_req_i.src_tag;
        request.cmd = l1_bus_req_i.cmd;
        request.line = l1_bus_req_i.line;
        log_event(LogBusRequest, agent_i, '0, OP_LOAD, l1_bus_req_i.line, request, '0, 1'b0, '0,
                  RSP_OKAY);
      end
      last_req <= l1_bus_req_i;
      if (l1_bus_sresp_i.valid && l1_bus_sresp_i.kill) begin
        bus_commit_t killed;
        bus_snoop_t  snoop;
        snoop = broadcast[l1_bus_sresp_i.tid];
        killed = '0;
        killed.valid = 1'b1;
        killed.killed = 1'b1;
        killed.tid = l1_bus_sresp_i.tid;
        killed.src = snoop.src;
        killed.src_tag = snoop.src_tag;
        killed.cmd = snoop.cmd;
        killed.line = snoop.line;
        log_event(LogKill, agent_i, '0, OP_LOAD, snoop.line, killed, l1_bus_sresp_i.tid, 1'b0, '0,
                  RSP_OKAY);
      end
    end
  end

endmodule
