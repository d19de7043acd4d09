// Snoop agent model: clean-line state changes and snoop-window lines

module pipe_snoop_bfm
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  int                                rate_pct_i,
  input  logic        [LineAddrW-1:0]       window_line_i,
  output logic        [IndexW-1:0]          sp_tp_state_rd_set_o,
  input  line_state_e [Ways-1:0]            tp_sp_state_rd_row_i,
  output l1_state_wr_t                      sp_tp_state_wr_o,
  output l1_window_t  [SnoopWindow-1:0]     sp_tp_window_o
);

  logic [IndexW-1:0] set_q;
  logic [WayW-1:0]   way_q;
  logic              fire_q;
  l1_window_t [SnoopWindow-1:0] window_q;

  assign sp_tp_state_rd_set_o = set_q;
  assign sp_tp_window_o       = window_q;

  // Downgrade or drop a clean line, read and written in one cycle like a commit
  always_comb begin
    line_state_e state;
    state            = tp_sp_state_rd_row_i[way_q];
    sp_tp_state_wr_o = '0;
    if (fire_q && ((state == LS_E) || (state == LS_S))) begin
      sp_tp_state_wr_o.valid = 1'b1;
      sp_tp_state_wr_o.set   = set_q;
      sp_tp_state_wr_o.way   = way_q;
      sp_tp_state_wr_o.state = ((state == LS_E) && ($urandom_range(1) != 0)) ? LS_S : LS_I;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q    <= '0;
      way_q    <= '0;
      fire_q   <= 1'b0;
      window_q <= '0;
    end else begin
      set_q  <= window_line_i[IndexW-1:0];
      way_q  <= WayW'($urandom);
      fire_q <= ($urandom % 100) < rate_pct_i;
      window_q[0].valid <= ($urandom % 100) < rate_pct_i;
      window_q[0].line  <= window_line_i;
      for (int k = 1; k < SnoopWindow; k++) begin
        window_q[k] <= window_q[k-1];
      end
    end
  end

endmodule
