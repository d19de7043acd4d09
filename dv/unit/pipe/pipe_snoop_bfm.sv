// Snoop agent model: snoop-window lines and their commits on clean lines

module pipe_snoop_bfm
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_stim_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  int                                rate_pct_i,
  input  logic        [LineAddrW-1:0]       window_line_i,
  input  l1_tag_wr_t                        tp_sp_tag_wr_i,
  output logic        [IndexW-1:0]          sp_tp_state_rd_set_o,
  input  line_state_e [Ways-1:0]            tp_sp_state_rd_row_i,
  output l1_state_wr_t                      sp_tp_state_wr_o,
  output l1_window_t  [SnoopWindow-1:0]     sp_tp_window_o,
  output int                                commits_o
);

  localparam int unsigned Sets = 1 << IndexW;
  localparam int unsigned Last = SnoopWindow - 1;

  typedef enum logic [1:0] {
    SNOOP_NONE,
    SNOOP_SHARED,
    SNOOP_UNIQUE
  } snoop_kind_e;

  // Duplicate tag copy, written only at allocation like the cache's own
  logic [Ways-1:0][TagW-1:0] tag_q[Sets];
  logic [Ways-1:0]           known_q[Sets];

  l1_window_t  [SnoopWindow-1:0] window_q;
  snoop_kind_e [SnoopWindow-1:0] kind_q;
  logic        [SnoopWindow-1:0] hit_q;
  logic        [SnoopWindow-1:0][WayW-1:0] way_q;

  logic [IndexW-1:0] commit_set;
  logic [TagW-1:0]   commit_tag;
  int                commits_q;

  assign sp_tp_window_o = window_q;
  assign commits_o      = commits_q;

  // Read the state row of the line in the commit cycle
  assign commit_set           = window_q[Last].line[IndexW-1:0];
  assign commit_tag           = TagW'(window_q[Last].line >> IndexW);
  assign sp_tp_state_rd_set_o = commit_set;

  // Commit in the last window cycle, only on a clean line that the tag read at T found.
  // Dirty lines are left alone because the model supplies no data.
  always_comb begin
    line_state_e state;
    state            = tp_sp_state_rd_row_i[way_q[Last]];
    sp_tp_state_wr_o = '0;
    if (window_q[Last].valid && hit_q[Last] && (kind_q[Last] != SNOOP_NONE)
        && known_q[commit_set][way_q[Last]] && (tag_q[commit_set][way_q[Last]] == commit_tag)
        && ((state == LS_E) || (state == LS_S))) begin
      sp_tp_state_wr_o.valid = 1'b1;
      sp_tp_state_wr_o.set   = commit_set;
      sp_tp_state_wr_o.way   = way_q[Last];
      sp_tp_state_wr_o.state = ((state == LS_E) && (kind_q[Last] == SNOOP_SHARED)) ? LS_S : LS_I;
    end
  end

  // Enter a line into the window with its tag read at T, and shift it along
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      kind_q    <= '{default: SNOOP_NONE};
      hit_q     <= '0;
      way_q     <= '0;
      commits_q <= 0;
      for (int s = 0; s < Sets; s++) known_q[s] <= '0;
    end else begin
      logic [IndexW-1:0] set;
      logic [TagW-1:0]   tag;
      int                pick;
      set  = window_line_i[IndexW-1:0];
      tag  = TagW'(window_line_i >> IndexW);
      pick = stim_word(StreamAgent + 1) % 4;
      window_q[0].valid <= (stim_word(StreamAgent + 1) % 100) < rate_pct_i;
      window_q[0].line  <= window_line_i;
      kind_q[0]         <= (pick == 0) ? SNOOP_NONE : ((pick == 1) ? SNOOP_UNIQUE : SNOOP_SHARED);
      hit_q[0]          <= 1'b0;
      way_q[0]          <= '0;
      for (int w = 0; w < Ways; w++) begin
        if (known_q[set][w] && (tag_q[set][w] == tag)) begin
          hit_q[0] <= 1'b1;
          way_q[0] <= WayW'(w);
        end
      end
      for (int k = 1; k < SnoopWindow; k++) begin
        window_q[k] <= window_q[k-1];
        kind_q[k]   <= kind_q[k-1];
        hit_q[k]    <= hit_q[k-1];
        way_q[k]    <= way_q[k-1];
      end
      if (tp_sp_tag_wr_i.valid) begin
        tag_q[tp_sp_tag_wr_i.set]   <= tp_sp_tag_wr_i.row;
        known_q[tp_sp_tag_wr_i.set] <= '1;
      end
      if (sp_tp_state_wr_o.valid) commits_q <= commits_q + 1;
    end
  end

endmodule
