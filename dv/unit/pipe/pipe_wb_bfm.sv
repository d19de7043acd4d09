// Writeback buffer model for the pipeline testbench

module pipe_wb_bfm
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           copy_hold_i,
  input  logic                           tp_h4_lookup_valid_s1_i,
  input  logic         [LineAddrW-1:0]   tp_h4_lookup_line_s1_i,
  output logic                           wb_tp_lookup_hit_s1_o,
  input  l1_victim_t                     tp_wb_victim_s2_i,
  output logic                           wb_tp_victim_ready_o,
  output l1_wake_t                       wb_l1_wake_o,
  input  l1_pend_wr_t  [PendWrites-1:0]  tp_h4_pend_wr_i,
  output logic         [WbEntries-1:0]   copy_pend_o,
  output logic         [IndexW-1:0]      copy_set_o,
  output logic         [WayW-1:0]        copy_way_o,
  output da_side_req_t [Banks-1:0]       wb_h4_side_req_o,
  input  logic         [Banks-1:0]       h4_wb_side_gnt_i,
  input  da_side_rsp_t [Banks-1:0]       da_h4_side_rsp_i
);

  import pipe_mem_pkg::*;

  logic             busy;
  l1_victim_t       victim;
  logic [Banks-1:0] granted;
  logic [Banks-1:0] got;
  logic [511:0]     line_buf;
  int               hold;
  logic [Banks-1:0] raised;

  assign wb_tp_lookup_hit_s1_o = tp_h4_lookup_valid_s1_i && busy
                              && (victim.line == tp_h4_lookup_line_s1_i);
  assign wb_tp_victim_ready_o  = !busy;

  // Read the victim rows once no pipeline write to them is pending
  always_comb begin
    wb_h4_side_req_o = '0;
    for (int b = 0; b < Banks; b++) begin
      logic pend;
      pend = 1'b0;
      for (int p = 0; p < PendWrites; p++) begin
        if (tp_h4_pend_wr_i[p].valid && (tp_h4_pend_wr_i[p].set == victim.line[IndexW-1:0])
            && (tp_h4_pend_wr_i[p].way == victim.way)) begin
          pend = 1'b1;
        end
      end
      if (busy && !granted[b] && (!pend || raised[b]) && !copy_hold_i) begin
        wb_h4_side_req_o[b].valid = 1'b1;
        wb_h4_side_req_o[b].set   = victim.line[IndexW-1:0];
        wb_h4_side_req_o[b].way   = victim.way;
      end
    end
    copy_pend_o    = '0;
    copy_pend_o[0] = busy && (got != '1);
    copy_set_o     = victim.line[IndexW-1:0];
    copy_way_o     = victim.way;
  end

  // Copy the victim out, write it to memory after a short hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy         <= 1'b0;
      granted      <= '0;
      got          <= '0;
      hold         <= 0;
      victim       <= '0;
      wb_l1_wake_o <= '0;
      raised       <= '0;
    end else begin
      wb_l1_wake_o <= '0;
      for (int b = 0; b < Banks; b++) begin
        raised[b] <= wb_h4_side_req_o[b].valid && !h4_wb_side_gnt_i[b];
      end
      if (tp_wb_victim_s2_i.valid) begin
        if (busy) $error("wb model: victim while busy");
        busy    <= 1'b1;
        victim  <= tp_wb_victim_s2_i;
        granted <= '0;
        got     <= '0;
        hold    <= 0;
      end else if (busy) begin
        for (int b = 0; b < Banks; b++) begin
          if (h4_wb_side_gnt_i[b]) granted[b] <= 1'b1;
          if (da_h4_side_rsp_i[b].valid && granted[b] && !got[b]) begin
            line_buf[b*256+:256] <= da_h4_side_rsp_i[b].data;
            got[b]               <= 1'b1;
          end
        end
        if (got == '1) begin
          hold <= hold + 1;
          if (hold == 6) begin
            write_line(victim.line, line_buf);
            busy                    <= 1'b0;
            wb_l1_wake_o.wb_free    <= 1'b1;
            wb_l1_wake_o.line_valid <= 1'b1;
            wb_l1_wake_o.line       <= victim.line;
          end
        end
      end
    end
  end

endmodule
