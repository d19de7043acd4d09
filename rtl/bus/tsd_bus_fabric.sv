// Split-transaction bus fabric

module tsd_bus_fabric
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // L1 agents
  input  bus_req_t   [NumCores-1:0] l1_bus_req_i,
  output logic       [NumCores-1:0] bus_l1_grant_o,
  input  bus_sresp_t [NumCores-1:0] l1_bus_sresp_i,
  input  bus_beat_t  [NumCores-1:0] l1_bus_beat_i,
  output logic       [NumCores-1:0] bus_l1_beat_ready_o,

  // Memory-side agent
  input  bus_req_t   mem_bus_req_i,
  input  bus_req_t   mem_bus_next_i,
  output logic       bus_mem_grant_o,
  input  bus_sresp_t mem_bus_sresp_i,
  input  bus_beat_t  mem_bus_beat_i,
  output logic       bus_mem_beat_ready_o,
  input  bus_cmpl_t  mem_bus_cmpl_i,

  // Broadcasts to every agent
  output bus_snoop_t  bus_snoop_o,
  output bus_commit_t bus_commit_o,
  output bus_beat_t   bus_beat_o,
  output bus_cmpl_t   bus_cmpl_o
);

  localparam int unsigned NumReq = NumCores + 1;
  localparam int unsigned WindowCompare = 2;

  typedef struct packed {
    logic [AgentW-1:0]  dst;
    logic [SrcTagW-1:0] src_tag;
    logic               err;
  } cmpl_body_t;

  // Agent vectors, the memory side last
  bus_req_t    [       NumReq-1:0]                agent_req;
  bus_sresp_t  [       NumReq-1:0]                agent_sresp;
  bus_beat_t   [       NumReq-1:0]                agent_beat;
  logic        [       NumReq-1:0]                agent_grant_t;
  logic        [       NumReq-1:0]                agent_beat_ready;

  // Arbiter, window and ID pool
  bus_snoop_t                                     snoop_t;
  logic                                           victim_valid_t;
  logic                       [LineAddrW-1:0]     victim_line_t;
  logic        [WindowCompare-1:0]                window_valid;
  logic        [WindowCompare-1:0][LineAddrW-1:0] window_line;
  logic                                           ids_avail;
  logic        [       TxnIdW-1:0]                ids_tid;
  logic                                           arb_alloc;
  bus_commit_t                                    commit_t4;
  logic        [       NumReq-1:0]                commit_src_t4;
  logic                                           commit_free_t4;
  logic                                           beat_free;
  logic        [       TxnIdW-1:0]                beat_free_tid;

  // Line order
  logic                                           order_valid_t2;
  logic        [     NumCores-1:0]                order_src_t2;
  bus_cmd_e                                       order_cmd_t2;
  logic        [    LineAddrW-1:0]                order_line_t2;
  logic                                           order_conflict_t4;
  logic        [     NumCores-1:0]                order_shared_t4;
  logic                                           order_kill_t3;

  // Completion register
  logic                                           cmpl_valid_q;
  cmpl_body_t                                     cmpl_body_q;

  assign agent_req   = {mem_bus_req_i, l1_bus_req_i};
  assign agent_sresp = {mem_bus_sresp_i, l1_bus_sresp_i};
  assign agent_beat  = {mem_bus_beat_i, l1_bus_beat_i};

  tsd_bus_arbiter #(
    .NumCores(NumCores)
  ) u_arbiter (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .agent_arb_req_i   (agent_req),
    .mem_arb_next_i    (mem_bus_next_i),
    .window_arb_valid_i(window_valid),
    .window_arb_line_i (window_line),
    .ids_arb_avail_i   (ids_avail),
    .ids_arb_tid_i     (ids_tid),
    .arb_ids_alloc_o   (arb_alloc),
    .commit_arb_kill_i (commit_t4.valid & commit_t4.killed),
    .commit_arb_src_i  (commit_src_t4),
    .arb_snoop_t_o     (snoop_t),
    .arb_victim_valid_t_o (victim_valid_t),
    .arb_victim_line_t_o  (victim_line_t),
    .arb_grant_t_o     (agent_grant_t)
  );

  tsd_bus_window #(
    .NumCores(NumCores)
  ) u_window (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .arb_window_snoop_t_i       (snoop_t),
    .arb_window_victim_valid_t_i (victim_valid_t),
    .arb_window_victim_line_t_i  (victim_line_t),
    .arb_window_grant_t_i       (agent_grant_t),
    .agent_window_sresp_i       (agent_sresp),
    .order_window_kill_t3_i     (order_kill_t3),
    .window_arb_valid_o         (window_valid),
    .window_arb_line_o          (window_line),
    .window_order_valid_t2_o    (order_valid_t2),
    .window_order_src_t2_o      (order_src_t2),
    .window_order_cmd_t2_o      (order_cmd_t2),
    .window_order_line_t2_o     (order_line_t2),
    .window_commit_t4_o         (commit_t4),
    .window_commit_src_t4_o     (commit_src_t4),
    .window_ids_free_t4_o       (commit_free_t4),
    .window_order_conflict_t4_o (order_conflict_t4),
    .window_order_shared_t4_o   (order_shared_t4)
  );

  tsd_bus_order #(
    .NumCores(NumCores)
  ) u_order (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .arb_order_valid_t_i       (snoop_t.valid),
    .arb_order_src_t_i         (snoop_t.src),
    .arb_order_src_tag_t_i     (snoop_t.src_tag),
    .arb_order_line_t_i        (snoop_t.line),
    .window_order_valid_t2_i   (order_valid_t2),
    .window_order_src_t2_i     (order_src_t2),
    .window_order_cmd_t2_i     (order_cmd_t2),
    .window_order_line_t2_i    (order_line_t2),
    .window_order_valid_t4_i   (commit_t4.valid),
    .window_order_killed_t4_i  (commit_t4.killed),
    .window_order_src_t4_i     (commit_src_t4[NumCores-1:0]),
    .window_order_src_tag_t4_i (commit_t4.src_tag),
    .window_order_cmd_t4_i     (commit_t4.cmd),
    .window_order_line_t4_i    (commit_t4.line),
    .window_order_conflict_t4_i(order_conflict_t4),
    .window_order_shared_t4_i  (order_shared_t4),
    .order_window_kill_t3_o    (order_kill_t3)
  );

  tsd_bus_ids u_ids (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .arb_ids_alloc_i  (arb_alloc),
    .ids_arb_avail_o  (ids_avail),
    .ids_arb_tid_o    (ids_tid),
    .commit_ids_free_i(commit_free_t4),
    .commit_ids_tid_i (commit_t4.tid),
    .beats_ids_free_i (beat_free),
    .beats_ids_tid_i  (beat_free_tid)
  );

  tsd_bus_beats #(
    .NumCores(NumCores)
  ) u_beats (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .agent_beats_beat_i (agent_beat),
    .beats_agent_ready_o(agent_beat_ready),
    .beats_agent_beat_o (bus_beat_o),
    .beats_ids_free_o   (beat_free),
    .beats_ids_tid_o    (beat_free_tid)
  );

  // Forward memory-side acknowledgments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_valid_q <= 1'b0;
    end else begin
      cmpl_valid_q <= mem_bus_cmpl_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_bus_cmpl_i.valid) begin
      cmpl_body_q <= '{
        dst: mem_bus_cmpl_i.dst,
        src_tag: mem_bus_cmpl_i.src_tag,
        err: mem_bus_cmpl_i.err
      };
    end
  end

  // Drive the agents
  assign bus_l1_grant_o = agent_grant_t[NumCores-1:0];
  assign bus_mem_grant_o = agent_grant_t[NumCores];
  assign bus_l1_beat_ready_o = agent_beat_ready[NumCores-1:0];
  assign bus_mem_beat_ready_o = agent_beat_ready[NumCores];
  assign bus_snoop_o = snoop_t;
  assign bus_commit_o = commit_t4;
  assign bus_cmpl_o = '{
      valid: cmpl_valid_q,
      dst: cmpl_body_q.dst,
      src_tag: cmpl_body_q.src_tag,
      err: cmpl_body_q.err
    };

endmodule
