// Snoop window and ordering point

module tsd_bus_window
  import tsd_pkg::*;
#(
  parameter  int unsigned NumCores      = 8,
  localparam int unsigned NumReq        = NumCores + 1,
  localparam int unsigned WindowCompare = 2
) (
  input logic clk_i,
  input logic rst_ni,

  // Broadcast at T
  input bus_snoop_t                 arb_window_snoop_t_i,
  input logic       [NumReq-1:0]    arb_window_grant_t_i,
  input logic                       arb_window_victim_valid_t_i,
  input logic       [LineAddrW-1:0] arb_window_victim_line_t_i,

  // Snoop responses at T+3, the memory side last, and the line order's kill
  input bus_sresp_t [NumReq-1:0] agent_window_sresp_i,
  input logic                    order_window_kill_t3_i,

  // Lines at T+1 and T+2 for the arbiter
  output logic [WindowCompare-1:0]                window_arb_valid_o,
  output logic [WindowCompare-1:0][LineAddrW-1:0] window_arb_line_o,

  // Entry at T+2 for the line order
  output logic                    window_order_valid_t2_o,
  output logic     [NumCores-1:0] window_order_src_t2_o,
  output bus_cmd_e                window_order_cmd_t2_o,
  output logic [LineAddrW-1:0]    window_order_line_t2_o,

  // Commit or kill at T+4
  output bus_commit_t              window_commit_t4_o,
  output logic        [NumReq-1:0] window_commit_src_t4_o,
  output logic                     window_ids_free_t4_o,
  output logic                     window_order_conflict_t4_o,
  output logic      [NumCores-1:0] window_order_shared_t4_o
);

  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic [TxnIdW-1:0]    tid;
    logic [AgentW-1:0]    src;
    logic [SrcTagW-1:0]   src_tag;
    bus_cmd_e             cmd;
    logic [LineAddrW-1:0] line;
    logic                 victim_valid;
    logic [LineAddrW-1:0] victim_line;
  } window_entry_t;

  typedef struct packed {
    logic                killed;
    logic                shared;
    logic                owner;
    logic [NumCores-1:0] snarf;
    window_entry_t       entry;
  } commit_body_t;

  // Broadcasts in T+1 to T+3
  logic          [Stages-1:0]             stage_valid_q;
  window_entry_t [Stages-1:0]             stage_entry_q;
  logic          [Stages-1:0][NumReq-1:0] stage_src_q;

  // Combined responses at T+3
  logic                                   kill_t3;
  logic                                   conflict_t3;
  logic          [NumCores-1:0]           shared_each_t3;
  logic          [NumCores-1:0]           snarf_t3;
  logic                                   shared_t3;
  logic                                   owner_t3;
  logic                                   other_owner_t3;
  logic                                   own_owner_t3;
  logic                                   own_counts_t3;
  logic                                   dataless_t3;
  window_entry_t                          entry_t3;
  logic          [NumReq-1:0]             src_t3;

  // Ordering point
  logic                                   commit_valid_q;
  commit_body_t                           commit_body_q;
  logic          [NumReq-1:0]             commit_src_q;
  logic                                   commit_free_q;
  logic                                   commit_conflict_q;
  logic          [NumCores-1:0]           commit_shared_q;

  // Shift the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], arb_window_snoop_t_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_window_snoop_t_i.valid) begin
      stage_entry_q[0] <= '{
        tid: arb_window_snoop_t_i.tid,
        src: arb_window_snoop_t_i.src,
        src_tag: arb_window_snoop_t_i.src_tag,
        cmd: arb_window_snoop_t_i.cmd,
        line: arb_window_snoop_t_i.line,
        victim_valid: arb_window_victim_valid_t_i,
        victim_line: arb_window_victim_line_t_i
      };
      stage_src_q[0] <= arb_window_grant_t_i;
    end
    for (int unsigned s = 1; s < Stages; s++) begin
      if (stage_valid_q[s-1]) begin
        stage_entry_q[s] <= stage_entry_q[s-1];
        stage_src_q[s]   <= stage_src_q[s-1];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < WindowCompare; s++) begin
      window_arb_valid_o[s] = stage_valid_q[s];
      window_arb_line_o[s]  = stage_entry_q[s].line;
    end
  end

  // Show the line order the entry at T+2
  assign window_order_valid_t2_o = stage_valid_q[1];
  assign window_order_src_t2_o   = stage_src_q[1][NumCores-1:0];
  assign window_order_cmd_t2_o   = stage_entry_q[1].cmd;
  assign window_order_line_t2_o  = stage_entry_q[1].line;

  // Combine every agent's answer, the requester's shared and owner excluded
  assign entry_t3 = stage_entry_q[Stages-1];
  assign src_t3   = stage_src_q[Stages-1];

  always_comb begin
    kill_t3        = order_window_kill_t3_i;
    conflict_t3    = order_window_kill_t3_i;
    shared_t3      = 1'b0;
    other_owner_t3 = 1'b0;
    own_owner_t3   = 1'b0;
    for (int unsigned a = 0; a < NumReq; a++) begin
      kill_t3 |= agent_window_sresp_i[a].valid & agent_window_sresp_i[a].kill;
      if (a < NumCores) begin
        conflict_t3 |= agent_window_sresp_i[a].valid & agent_window_sresp_i[a].kill & ~src_t3[a];
        shared_each_t3[a] = agent_window_sresp_i[a].valid & agent_window_sresp_i[a].shared;
        snarf_t3[a] = agent_window_sresp_i[a].valid & agent_window_sresp_i[a].snarf & ~src_t3[a];
      end
      shared_t3 |= agent_window_sresp_i[a].valid & agent_window_sresp_i[a].shared & ~src_t3[a];
      other_owner_t3 |= agent_window_sresp_i[a].valid & agent_window_sresp_i[a].owner & ~src_t3[a];
      own_owner_t3 |= agent_window_sresp_i[a].valid & agent_window_sresp_i[a].owner & src_t3[a];
    end
  end

  // Count the requester's own owner answer for CleanShared and CleanInvalid, because it then
  // supplies its own dirty line to the memory side
  assign own_counts_t3 = (entry_t3.cmd == CMD_CLEAN_SHARED) || (entry_t3.cmd == CMD_CLEAN_INVALID);
  assign owner_t3      = other_owner_t3 | (own_owner_t3 & own_counts_t3);

  // Find transactions that end at their commit
  always_comb begin
    unique case (entry_t3.cmd)
      CMD_UPGRADE, CMD_MAKE_UNIQUE, CMD_MAKE_INVALID: dataless_t3 = 1'b1;
      CMD_CLEAN_SHARED, CMD_CLEAN_INVALID, CMD_BACK_INVALIDATE: dataless_t3 = ~owner_t3;
      default: dataless_t3 = 1'b0;
    endcase
  end

  // Register the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_free_q  <= 1'b0;
    end else begin
      commit_valid_q <= stage_valid_q[Stages-1];
      commit_free_q  <= stage_valid_q[Stages-1] & (kill_t3 | dataless_t3);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[Stages-1]) begin
      commit_body_q     <= '{killed: kill_t3, shared: shared_t3, owner: owner_t3, snarf: snarf_t3,
                             entry: entry_t3};
      commit_src_q      <= src_t3;
      commit_conflict_q <= conflict_t3;
      commit_shared_q   <= shared_each_t3;
    end
  end

  assign window_commit_t4_o = '{
      valid: commit_valid_q,
      killed: commit_body_q.killed,
      tid: commit_body_q.entry.tid,
      src: commit_body_q.entry.src,
      src_tag: commit_body_q.entry.src_tag,
      cmd: commit_body_q.entry.cmd,
      line: commit_body_q.entry.line,
      shared: commit_body_q.shared,
      owner: commit_body_q.owner,
      snarf: MaxCores'(commit_body_q.snarf),
      victim_valid: commit_body_q.entry.victim_valid,
      victim_line: commit_body_q.entry.victim_line
    };
  assign window_commit_src_t4_o = commit_src_q;
  assign window_ids_free_t4_o = commit_free_q;
  assign window_order_conflict_t4_o = commit_conflict_q;
  assign window_order_shared_t4_o = commit_shared_q;

endmodule
