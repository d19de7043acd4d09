// Core port checker

module tsd_core_port_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      core_l1_req_valid_i,
  input  core_req_t                                 core_l1_req_i,
  input  logic         [ThreadsPerCore-1:0]         l1_core_req_ready_o,
  input  logic                                      l1_core_rsp_valid_o,
  input  core_rsp_t                                 l1_core_rsp_o,
  input  logic                                      mf_cp_rsp_valid_i,
  input  core_rsp_t                                 mf_cp_rsp_i,
  input  logic                                      cp_mf_rsp_ready_o,
  input  tp_cp_rsp_t                                tp_cp_rsp_s3_i,
  input  logic                                      init_i,
  input  q_entry_t     [ThreadsPerCore-1:0][QueueDepth-1:0] q_i,
  input  tp_issue_t                                 tp_cp_issue_i,
  input  tp_cp_result_t                             tp_cp_result_s2_i,
  input  logic                                      bypass_i,
  input  logic         [ThreadsPerCore-1:0][QueueDepth-1:0] local_ok_i,
  input  logic         [ThreadsPerCore-1:0][QueueDepth-1:0] freed_i,
  input  logic                                      au_staged_i
);

  logic                  accept;
  logic [QueueDepth-1:0] tag_clash;
  logic [QueueDepth-1:0] mf_match;
  logic [QueueDepth-1:0] rsp_match;
  logic [ThreadsPerCore-1:0][QueueDepth-1:0] valid_i;
  logic [ThreadsPerCore-1:0][QueueDepth-1:0] in_mshr_i;
  logic [ThreadsPerCore-1:0][QueueDepth-1:0] in_pipe_i;
  logic [ThreadsPerCore-1:0][QueueDepth-1:0][ReqTagW-1:0] tag_i;
  logic                  rsp_store_no_rl;

  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      for (int unsigned i = 0; i < QueueDepth; i++) begin
        valid_i[t][i]   = q_i[t][i].valid;
        in_mshr_i[t][i] = q_i[t][i].valid && (q_i[t][i].state == Q_MSHR);
        in_pipe_i[t][i] = q_i[t][i].valid && (q_i[t][i].state == Q_PIPE);
        tag_i[t][i]     = q_i[t][i].tag;
      end
    end
  end

  assign accept = core_l1_req_valid_i && l1_core_req_ready_o[core_l1_req_i.thread];

  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      tag_clash[i] = valid_i[core_l1_req_i.thread][i]
                  && (tag_i[core_l1_req_i.thread][i] == core_l1_req_i.tag);
      mf_match[i]  = in_mshr_i[mf_cp_rsp_i.thread][i]
                  && (tag_i[mf_cp_rsp_i.thread][i] == mf_cp_rsp_i.tag);
      rsp_match[i] = valid_i[l1_core_rsp_o.thread][i]
                  && (tag_i[l1_core_rsp_o.thread][i] == l1_core_rsp_o.tag);
    end
  end

  // Count the cycles each ready local response has waited
  logic [ThreadsPerCore-1:0][QueueDepth-1:0][LocalRspBoundW-1:0] local_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
        for (int unsigned i = 0; i < QueueDepth; i++) begin
          if (!local_ok_i[t][i] || freed_i[t][i]) begin
            local_wait_q[t][i] <= '0;
          end else if (local_wait_q[t][i] != '1) begin
            local_wait_q[t][i] <= local_wait_q[t][i] + 1'b1;
          end
        end
      end
    end
  end

  // Find a store answered that carries no rl
  always_comb begin
    rsp_store_no_rl = 1'b0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (rsp_match[i] && (q_i[l1_core_rsp_o.thread][i].kind == Q_ACK)
          && !q_i[l1_core_rsp_o.thread][i].rl) begin
        rsp_store_no_rl = 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i); endclocking

  // A staged atomic answer holds the port alone, dropped or not
  a_staged_alone: assert property (disable iff (!rst_ni)
    au_staged_i |-> !tp_cp_rsp_s3_i.valid && !(mf_cp_rsp_valid_i && cp_mf_rsp_ready_o));

  // Every response field is zero while the valid is low, also when a snoop drops the atomic
  // answer late in the cycle and in reset
  a_rsp_zero_idle: assert property (!l1_core_rsp_valid_o |-> (l1_core_rsp_o == '0));

  // No request is taken before the first edge after reset
  a_ready_in_reset: assert property (@(posedge clk_i) !init_i |-> l1_core_req_ready_o == '0);

  // The core keeps tags unique among a thread's outstanding requests
  a_tag_unique: assert property (disable iff (!rst_ni) accept |-> tag_clash == '0);

  // Every response answers exactly one outstanding request
  a_rsp_outstanding: assert property (disable iff (!rst_ni) l1_core_rsp_valid_o |-> $onehot(rsp_match));

  // A line-buffer response names a load held by an MSHR
  a_mf_target: assert property (
    disable iff (!rst_ni) mf_cp_rsp_valid_i && cp_mf_rsp_ready_o |-> $onehot(mf_match)
  );

  // The sticky store error goes out only on a fence or an rl operation, so a plain or aq store
  // is never answered ERROR
  a_sticky_store_rl: assert property (
    disable iff (!rst_ni) l1_core_rsp_valid_o && rsp_store_no_rl |-> l1_core_rsp_o.status != RSP_ERROR
  );

  // The response port has one user a cycle
  a_s3_owns_port: assert property (disable iff (!rst_ni) tp_cp_rsp_s3_i.valid |-> !cp_mf_rsp_ready_o);

  // Issue, outcomes and responses name live entries
  a_issue_live: assert property (
    disable iff (!rst_ni)
    tp_cp_issue_i.valid |-> valid_i[tp_cp_issue_i.thread][tp_cp_issue_i.idx]
  );
  a_issue_one: assert property (disable iff (!rst_ni) !(tp_cp_issue_i.valid && bypass_i));
  a_result_in_pipe: assert property (
    disable iff (!rst_ni)
    tp_cp_result_s2_i.valid |-> in_pipe_i[tp_cp_result_s2_i.thread][tp_cp_result_s2_i.idx]
  );
  a_s3_in_pipe: assert property (
    disable iff (!rst_ni)
    tp_cp_rsp_s3_i.valid |-> in_pipe_i[tp_cp_rsp_s3_i.rsp.thread][tp_cp_rsp_s3_i.idx]
  );

  // A ready local response answers within LocalRspBound cycles
  for (genvar t = 0; t < ThreadsPerCore; t++) begin : gen_local_thread
    for (genvar i = 0; i < QueueDepth; i++) begin : gen_local_slot
      a_local_bound: assert property (
        disable iff (!rst_ni)
        local_ok_i[t][i] && !freed_i[t][i] |-> local_wait_q[t][i] < LocalRspBoundW'(LocalRspBound)
      );
    end
  end

endmodule
