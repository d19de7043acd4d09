// Line order of killed requests

module tsd_bus_order
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // Broadcast at T
  input logic                 arb_order_valid_t_i,
  input logic [   AgentW-1:0] arb_order_src_t_i,
  input logic [  SrcTagW-1:0] arb_order_src_tag_t_i,
  input logic [LineAddrW-1:0] arb_order_line_t_i,

  // Window entry at T+2, the requesting L1 one-hot
  input logic                 window_order_valid_t2_i,
  input logic [ NumCores-1:0] window_order_src_t2_i,
  input bus_cmd_e             window_order_cmd_t2_i,
  input logic [LineAddrW-1:0] window_order_line_t2_i,

  // Commit at T+4, with the line-conflict kill and the shared answers registered at T+3
  input logic                 window_order_valid_t4_i,
  input logic                 window_order_killed_t4_i,
  input logic [ NumCores-1:0] window_order_src_t4_i,
  input logic [  SrcTagW-1:0] window_order_src_tag_t4_i,
  input bus_cmd_e             window_order_cmd_t4_i,
  input logic [LineAddrW-1:0] window_order_line_t4_i,
  input logic                 window_order_conflict_t4_i,
  input logic [ NumCores-1:0] window_order_shared_t4_i,

  // Kill of a broadcast passing an older record, at T+3
  output logic order_window_kill_t3_o
);

  localparam int unsigned Tags = 1 << SrcTagW;
  localparam int unsigned IdleW = 11;

  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [SrcTagW-1:0]   src_tag;
    logic                 read_shared;
  } record_t;

  // One record per L1
  logic    [NumCores-1:0]                record_valid_q;
  record_t [NumCores-1:0]                record_q;
  logic    [NumCores-1:0][NumCores-1:0]  record_older_q;
  logic    [NumCores-1:0][   IdleW-1:0]  record_idle_q;
  logic    [NumCores-1:0][    Tags-1:0]  record_seen_q;

  // Broadcast at T
  logic    [NumCores-1:0]                broadcast_own_t;
  logic    [NumCores-1:0]                broadcast_tag_hit_t;
  logic    [NumCores-1:0]                broadcast_seen_t;
  logic    [NumCores-1:0]                gone_t;

  // Commit at T+4
  logic    [NumCores-1:0]                commit_line_hit_t4;
  logic    [NumCores-1:0]                done_t4;
  logic    [NumCores-1:0]                snarf_t4;
  logic    [NumCores-1:0]                create_t4;
  logic    [NumCores-1:0]                drop;
  logic    [NumCores-1:0]                idle_out;
  logic                                  commit_recordable_t4;

  // Window entry at T+2
  logic    [NumCores-1:0]                line_hit_t2;
  logic    [NumCores-1:0]                ahead_t2;
  logic                                  orderable_t2;
  logic                                  kill_t3_q;

  // See each L1's broadcasts for its recorded request
  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      broadcast_own_t[a]     = arb_order_valid_t_i & (arb_order_src_t_i == AgentW'(a));
      broadcast_tag_hit_t[a] = arb_order_src_tag_t_i == record_q[a].src_tag;
      broadcast_seen_t[a]    = record_seen_q[a][arb_order_src_tag_t_i];
    end
  end

  // Drop a record whose request is gone: its tag asks for another line, or another entry of the
  // L1 is broadcast twice while it waits, which the L1 bus port never does for a waiting entry
  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      gone_t[a] = record_valid_q[a] & broadcast_own_t[a]
                & ((broadcast_tag_hit_t[a] & (record_q[a].line != arb_order_line_t_i))
                   | (~broadcast_tag_hit_t[a] & broadcast_seen_t[a]));
    end
  end

  // Take the commit: a record ends with an unkilled request of its L1 on its line, or when
  // another L1's ReadShared that it answered shared to commits, because its ReadShared snarfed it
  assign commit_recordable_t4 = (window_order_cmd_t4_i != CMD_WRITE_BACK)
                              && (window_order_cmd_t4_i != CMD_BACK_INVALIDATE);

  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      commit_line_hit_t4[a] = record_q[a].line == window_order_line_t4_i;
    end
  end

  assign done_t4 = record_valid_q & commit_line_hit_t4 & window_order_src_t4_i
                 & {NumCores{window_order_valid_t4_i & ~window_order_killed_t4_i
                             & commit_recordable_t4}};

  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      snarf_t4[a] = record_valid_q[a] & record_q[a].read_shared & commit_line_hit_t4[a]
                  & window_order_shared_t4_i[a] & ~window_order_src_t4_i[a]
                  & window_order_valid_t4_i & ~window_order_killed_t4_i
                  & (window_order_cmd_t4_i == CMD_READ_SHARED);
    end
  end

  // Record a request killed for its line when its L1 holds no record
  assign create_t4 = ~record_valid_q & window_order_src_t4_i
                   & {NumCores{window_order_valid_t4_i & window_order_killed_t4_i
                               & window_order_conflict_t4_i & commit_recordable_t4}};

  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      idle_out[a] = &record_idle_q[a];
    end
  end

  assign drop = gone_t | done_t4 | snarf_t4 | idle_out;

  // Update the records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
    end else begin
      record_valid_q <= (record_valid_q & ~drop) | create_t4;
    end
  end

  for (genvar a = 0; a < NumCores; a++) begin : gen_record
    always_ff @(posedge clk_i) begin
      if (create_t4[a]) begin
        record_q[a] <= '{
          line: window_order_line_t4_i,
          src_tag: window_order_src_tag_t4_i,
          read_shared: window_order_cmd_t4_i == CMD_READ_SHARED
        };
      end
    end

    // Count idle cycles and note the other entries broadcast since the recorded one
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        record_idle_q[a] <= '0;
        record_seen_q[a] <= '0;
      end else if (create_t4[a] || broadcast_own_t[a] || !record_valid_q[a]) begin
        record_idle_q[a] <= '0;
        if (create_t4[a] || !record_valid_q[a] || broadcast_tag_hit_t[a]) begin
          record_seen_q[a] <= '0;
        end else begin
          record_seen_q[a][arb_order_src_tag_t_i] <= 1'b1;
        end
      end else begin
        record_idle_q[a] <= record_idle_q[a] + IdleW'(1);
      end
    end
  end

  // Age the records: a new record is behind every record held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_older_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumCores; i++) begin
        for (int unsigned j = 0; j < NumCores; j++) begin
          if (create_t4[j]) begin
            record_older_q[i][j] <= (i != j);
          end else if (create_t4[i]) begin
            record_older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // Kill a request to a line on which another L1 holds an older record, or any record when its
  // own L1 holds none there. The compare is made at T+2, because a record is written at T+4 and
  // the next broadcast to its line can come three cycles after the killed one.
  assign orderable_t2 = window_order_valid_t2_i && (window_order_cmd_t2_i != CMD_WRITE_BACK)
                     && (window_order_cmd_t2_i != CMD_BACK_INVALIDATE);

  always_comb begin
    for (int unsigned a = 0; a < NumCores; a++) begin
      line_hit_t2[a] = record_valid_q[a] & (record_q[a].line == window_order_line_t2_i);
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      ahead_t2[c] = 1'b0;
      for (int unsigned a = 0; a < NumCores; a++) begin
        if (a != c) begin
          ahead_t2[c] |= line_hit_t2[a] & ~(line_hit_t2[c] & record_older_q[c][a]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_t3_q <= 1'b0;
    end else begin
      kill_t3_q <= orderable_t2 & (|(ahead_t2 & window_order_src_t2_i));
    end
  end

  assign order_window_kill_t3_o = kill_t3_q;

endmodule
