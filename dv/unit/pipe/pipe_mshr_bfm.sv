// MSHR file model for the pipeline testbench

module pipe_mshr_bfm
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_stim_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  int                             latency_i,
  input  int                             shared_pct_i,
  input  logic                           ready_stall_i,
  input  logic                           tp_h4_lookup_valid_s1_i,
  input  logic         [LineAddrW-1:0]   tp_h4_lookup_line_s1_i,
  output l1_lookup_t                     mf_tp_lookup_s1_o,
  input  l1_alloc_t                      tp_mf_alloc_s2_i,
  output logic                           mf_tp_alloc_ready_o,
  output l1_state_wr_t                   mf_tp_state_wr_o,
  output logic                           mf_cp_rsp_valid_o,
  output core_rsp_t                      mf_cp_rsp_o,
  input  logic                           cp_mf_rsp_ready_i,
  output logic                           mf_tp_rsp_urgent_o,
  output l1_sb_done_t                    mf_sb_done_o,
  output l1_wake_t                       mf_l1_wake_o,
  input  logic         [WbEntries-1:0]   copy_pend_i,
  input  logic         [IndexW-1:0]      copy_set_i,
  input  logic         [WayW-1:0]        copy_way_i,
  output da_side_req_t [Banks-1:0]       mf_h4_side_req_o,
  input  logic         [Banks-1:0]       h4_mf_side_gnt_i,
  input  da_side_rsp_t [Banks-1:0]       da_h4_side_rsp_i
);

  import pipe_mem_pkg::*;

  typedef enum int {
    ST_IDLE,
    ST_WAIT,
    ST_READ,
    ST_SERVE,
    ST_WRITE,
    ST_WAKE
  } step_e;

  l1_alloc_t    entry[Mshrs];
  logic         busy[Mshrs];
  int           age[Mshrs];
  int           order[$];
  step_e        step;
  int           cur;
  logic [511:0] line_buf;
  logic [Banks-1:0] done_bank;
  logic [Banks-1:0] read_pend;
  int           rsp_wait;
  logic         ready_q;
  logic         install_shared;
  logic [Banks-1:0] raised;

  // Match the S1 line against live entries
  always_comb begin
    mf_tp_lookup_s1_o = '0;
    for (int i = 0; i < Mshrs; i++) begin
      if (busy[i] && (entry[i].line == tp_h4_lookup_line_s1_i)) begin
        mf_tp_lookup_s1_o.mshr_hit = tp_h4_lookup_valid_s1_i;
        mf_tp_lookup_s1_o.mshr_idx = MshrW'(i);
        mf_tp_lookup_s1_o.mshr_committed = (step != ST_IDLE) && (step != ST_WAIT) && (cur == i);
      end
    end
  end

  assign mf_tp_alloc_ready_o = ready_q;

  // Drive the response and side requests from the step in service
  always_comb begin
    mf_cp_rsp_valid_o  = (step == ST_SERVE) && (entry[cur].target.kind == TGT_LOAD);
    mf_cp_rsp_o        = '0;
    mf_cp_rsp_o.thread = entry[cur].target.thread;
    mf_cp_rsp_o.tag    = entry[cur].target.tag;
    mf_cp_rsp_o.data   = line_buf[entry[cur].target.word*64+:64];
    mf_cp_rsp_o.status = RSP_OKAY;
    mf_tp_rsp_urgent_o = mf_cp_rsp_valid_o && (rsp_wait >= 8);
    mf_h4_side_req_o   = '0;
    for (int b = 0; b < Banks; b++) begin
      logic copy_wait;
      copy_wait = 1'b0;
      for (int e = 0; e < WbEntries; e++) begin
        if (copy_pend_i[e] && (copy_set_i == entry[cur].line[IndexW-1:0]) && (copy_way_i == entry[cur].way)) begin
          copy_wait = 1'b1;
        end
      end
      if (((step == ST_WRITE) || (step == ST_READ)) && !done_bank[b] && (!copy_wait || raised[b])) begin
        mf_h4_side_req_o[b].valid = 1'b1;
        mf_h4_side_req_o[b].write = (step == ST_WRITE);
        mf_h4_side_req_o[b].set   = entry[cur].line[IndexW-1:0];
        mf_h4_side_req_o[b].way   = entry[cur].way;
        mf_h4_side_req_o[b].data  = line_buf[b*256+:256];
      end
    end
  end

  // Serve one entry at a time, oldest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Mshrs; i++) begin
        busy[i] <= 1'b0;
        age[i]  <= 0;
      end
      order.delete();
      step             <= ST_IDLE;
      cur              <= 0;
      done_bank        <= '0;
      read_pend        <= '0;
      rsp_wait         <= 0;
      ready_q          <= 1'b0;
      install_shared   <= 1'b0;
      raised           <= '0;
      mf_sb_done_o     <= '0;
      mf_l1_wake_o     <= '0;
      mf_tp_state_wr_o <= '0;
    end else begin
      int count;
      logic stall;
      mf_sb_done_o     <= '0;
      mf_l1_wake_o     <= '0;
      mf_tp_state_wr_o <= '0;
      for (int b = 0; b < Banks; b++) begin
        raised[b] <= mf_h4_side_req_o[b].valid && !h4_mf_side_gnt_i[b];
      end
      count = 0;
      for (int i = 0; i < Mshrs; i++) begin
        if (busy[i]) begin
          age[i] <= age[i] + 1;
          count++;
        end
      end
      if (tp_mf_alloc_s2_i.valid) begin
        int slot;
        slot = -1;
        count++;
        for (int i = Mshrs - 1; i >= 0; i--) begin
          if (!busy[i]) slot = i;
        end
        if (slot < 0) begin
          $error("mshr model: allocation with no free entry");
        end else begin
          entry[slot] <= tp_mf_alloc_s2_i;
          busy[slot]  <= 1'b1;
          age[slot]   <= 0;
          order.push_back(slot);
        end
      end
      stall = (stim_word(StreamAgent) % 8) == 0;
      ready_q <= (count < Mshrs) && !(ready_stall_i && stall);

      unique case (step)
        ST_IDLE: begin
          if (order.size() > 0) begin
            cur  <= order.pop_front();
            step <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (age[cur] >= latency_i) begin
            done_bank <= '0;
            read_pend <= '0;
            install_shared <= (entry[cur].target.kind == TGT_LOAD) && ((stim_word(StreamAgent) % 100) < shared_pct_i);
            if (entry[cur].req == MREQ_UPGRADE) begin
              step <= ST_READ;
            end else begin
              line_buf <= read_line(entry[cur].line);
              step     <= ST_SERVE;
            end
          end
        end
        ST_READ: begin
          for (int b = 0; b < Banks; b++) begin
            if (h4_mf_side_gnt_i[b] && mf_h4_side_req_o[b].valid) begin
              done_bank[b] <= 1'b1;
              read_pend[b] <= 1'b1;
            end
            if (read_pend[b] && da_h4_side_rsp_i[b].valid) begin
              line_buf[b*256+:256] <= da_h4_side_rsp_i[b].data;
              read_pend[b]         <= 1'b0;
            end
          end
          if ((done_bank == '1) && (read_pend == '0)) begin
            step <= ST_SERVE;
          end
        end
        ST_SERVE: begin
          if (entry[cur].target.kind == TGT_LOAD) begin
            rsp_wait <= rsp_wait + 1;
            if (cp_mf_rsp_ready_i) begin
              rsp_wait  <= 0;
              done_bank <= '0;
              step      <= ST_WRITE;
            end
          end else begin
            for (int b = 0; b < ByteEnW; b++) begin
              if (entry[cur].target.be[b]) begin
                line_buf[entry[cur].target.word*64+b*8+:8] <= entry[cur].target.data[b*8+:8];
              end
            end
            mf_sb_done_o.valid  <= 1'b1;
            mf_sb_done_o.idx    <= entry[cur].target.sb_idx;
            mf_sb_done_o.thread <= entry[cur].target.thread;
            done_bank           <= '0;
            step                <= ST_WRITE;
          end
        end
        ST_WRITE: begin
          for (int b = 0; b < Banks; b++) begin
            if (h4_mf_side_gnt_i[b] && mf_h4_side_req_o[b].valid) done_bank[b] <= 1'b1;
          end
          if (done_bank == '1) begin
            mf_tp_state_wr_o.valid <= 1'b1;
            mf_tp_state_wr_o.set   <= entry[cur].line[IndexW-1:0];
            mf_tp_state_wr_o.way   <= entry[cur].way;
            mf_tp_state_wr_o.state <= (entry[cur].target.kind == TGT_STORE) ? LS_M
                                    : install_shared ? LS_S : LS_E;
            // A clean install leaves memory as the owner of the data
            if (entry[cur].target.kind != TGT_STORE) begin
              write_line(entry[cur].line, line_buf);
            end
            step <= ST_WAKE;
          end
        end
        ST_WAKE: begin
          busy[cur]                <= 1'b0;
          mf_l1_wake_o.mshr_free  <= 1'b1;
          mf_l1_wake_o.line_valid <= 1'b1;
          mf_l1_wake_o.line       <= entry[cur].line;
          step                    <= ST_IDLE;
        end
        default: ;
      endcase
    end
  end

endmodule
