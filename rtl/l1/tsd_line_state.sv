// L1 line states and replacement

module tsd_line_state
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // Pipeline read in S1
  input  logic        [IndexW-1:0]       tp_ls_rd_set_i,
  output line_state_e [Ways-1:0]         ls_tp_rd_row_o,
  output logic        [Ways-2:0]         ls_tp_rd_plru_o,

  // Snoop pipeline read
  input  logic        [IndexW-1:0]       sp_tp_state_rd_set_i,
  output line_state_e [Ways-1:0]         tp_sp_state_rd_row_o,

  // Writes: snoop, fill and pass
  input  l1_state_wr_t                   sp_tp_state_wr_i,
  input  l1_state_wr_t                   mf_tp_state_wr_i,
  input  l1_state_wr_t                   tp_ls_state_wr_i,

  // Replacement update, marking one way most recently used
  input  logic                           tp_ls_touch_valid_i,
  input  logic        [IndexW-1:0]       tp_ls_touch_set_i,
  input  logic        [WayW-1:0]         tp_ls_touch_way_i
);

  line_state_e [Sets-1:0][Ways-1:0] state_q;
  logic        [Sets-1:0][Ways-2:0] plru_q;
  l1_state_wr_t                     snoop_wr_q;
  logic                             touch_valid_q;
  logic        [IndexW-1:0]         touch_set_q;
  logic        [WayW-1:0]           touch_way_q;

  // Show a read the snoop write still waiting in its register
  function automatic line_state_e [Ways-1:0] read_row(input line_state_e [Ways-1:0] row,
                                                      input logic [IndexW-1:0] set,
                                                      input l1_state_wr_t pending);
    line_state_e [Ways-1:0] result;
    result = row;
    if (pending.valid && (pending.set == set)) begin
      result[pending.way] = pending.state;
    end
    return result;
  endfunction

  // Read both ports before this cycle's writes
  assign ls_tp_rd_row_o       = read_row(state_q[tp_ls_rd_set_i], tp_ls_rd_set_i, snoop_wr_q);
  assign ls_tp_rd_plru_o      = plru_q[tp_ls_rd_set_i];
  assign tp_sp_state_rd_row_o = read_row(state_q[sp_tp_state_rd_set_i], sp_tp_state_rd_set_i,
                                         snoop_wr_q);

  // Register the snoop write, which comes late in the cycle from the commit input. It lands a
  // cycle later than it is decided, and reads see it through the bypass above in the meantime.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_wr_q <= '0;
    end else begin
      snoop_wr_q <= sp_tp_state_wr_i;
    end
  end

  // Apply the writes by priority, the last one winning on a shared way: the fill, then the
  // pass, then the registered snoop write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Sets; s++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          state_q[s][w] <= LS_I;
        end
      end
    end else begin
      if (mf_tp_state_wr_i.valid) begin
        state_q[mf_tp_state_wr_i.set][mf_tp_state_wr_i.way] <= mf_tp_state_wr_i.state;
      end
      if (tp_ls_state_wr_i.valid) begin
        state_q[tp_ls_state_wr_i.set][tp_ls_state_wr_i.way] <= tp_ls_state_wr_i.state;
      end
      if (snoop_wr_q.valid) begin
        state_q[snoop_wr_q.set][snoop_wr_q.way] <= snoop_wr_q.state;
      end
    end
  end

  // Register the touch, which comes from the S2 outcome late in the cycle. Replacement sees it
  // a cycle later, which can only change which way becomes the victim.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= 1'b0;
      touch_set_q   <= '0;
      touch_way_q   <= '0;
    end else begin
      touch_valid_q <= tp_ls_touch_valid_i;
      touch_set_q   <= tp_ls_touch_set_i;
      touch_way_q   <= tp_ls_touch_way_i;
    end
  end

  // Point the tree away from the touched way
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plru_q <= '0;
    end else if (touch_valid_q) begin
      plru_q[touch_set_q][0] <= !touch_way_q[1];
      if (touch_way_q[1]) begin
        plru_q[touch_set_q][2] <= !touch_way_q[0];
      end else begin
        plru_q[touch_set_q][1] <= !touch_way_q[0];
      end
    end
  end

endmodule
