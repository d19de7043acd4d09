// MSHR side ports and install

module tsd_mshr_install
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entries and their line buffers
    input mshr_entry_t [Mshrs-1:0]                                entry_i,
    input logic        [Mshrs-1:0][WordsPerLine-1:0][WordW-1:0] lb_i,
    input logic        [Mshrs-1:0][WordsPerLine-1:0]            lb_poison_i,
    input logic        [Mshrs-1:0]                                chain_i,
    input logic        [Mshrs-1:0]                                stored_i,
    input logic        [Mshrs-1:0]                                zero_fill_i,

    // Pending row writes of the pipeline and victim copy-outs
    input l1_pend_wr_t [ PendWrites-1:0] tp_h4_pend_wr_i,
    input copy_pend_t  [  WbEntries-1:0] wb_mf_copy_pend_i,

    // Data array side ports
    output da_side_req_t [Banks-1:0] mf_h4_side_req_o,
    input  logic         [Banks-1:0] h4_mf_side_gnt_i,

    // Row writes and reads granted to each entry
    output logic [Mshrs-1:0][Banks-1:0] wr_gnt_o,
    output logic [Mshrs-1:0][Banks-1:0] rd_gnt_o,
    output logic [Mshrs-1:0][Banks-1:0] rd_done_o,

    // Install and free
    output logic [   Mshrs-1:0] free_o,
    output logic [   Mshrs-1:0] rearm_o,
    output l1_state_wr_t        mf_tp_state_wr_o,
    output l1_install_t         mf_tp_install_o,
    output l1_wake_t            mf_l1_wake_o
);

  typedef struct packed {
    logic             valid;
    logic [MshrW-1:0] idx;
  } rd_pend_t;

  logic         [     Banks-1:0][         Mshrs-1:0]            wr_cand;
  logic         [     Banks-1:0][         Mshrs-1:0]            rd_cand;
  logic         [     Banks-1:0][         Mshrs-1:0]            wr_pick;
  logic         [     Banks-1:0][         MshrW-1:0]            wr_idx;
  logic         [     Banks-1:0]                                rd_any;
  logic         [     Banks-1:0][         MshrW-1:0]            rd_idx;
  logic         [     Banks-1:0][         MshrW-1:0]            data_idx;
  logic         [     Banks-1:0][         MshrW-1:0]            side_idx;
  rd_pend_t     [     Banks-1:0]                                rd_pend_q;
  rd_pend_t     [     Banks-1:0]                                side_hold_q;
  logic         [     Banks-1:0]                                side_hold_write_q;
  logic         [     Banks-1:0]                                data_valid;
  l1_pend_wr_t  [PendWrites-1:0]                                pend_wr_q;
  logic         [     Mshrs-1:0]                                copy_block;
  logic         [     Mshrs-1:0]                                inst_cand;
  logic                                                         inst_valid;
  logic         [     MshrW-1:0]                                inst_idx;
  line_state_e                                                  inst_state;

  // Hold a fill write until the victim copy-out of its set and way has read both rows
  always_comb begin
    copy_block = '0;
    for (int i = 0; i < Mshrs; i++) begin
      for (int e = 0; e < WbEntries; e++) begin
        if (wb_mf_copy_pend_i[e].valid && (wb_mf_copy_pend_i[e].set == set_of_line(
                entry_i[i].line
            )) && (wb_mf_copy_pend_i[e].way == entry_i[i].way)) begin
          copy_block[i] = 1'b1;
        end
      end
    end
  end

  // Take the pending row writes a cycle late. An Upgrade reads its rows only after its commit,
  // when no pass that found the line stable can still be in flight, and a pass to a line in
  // UPG_S or UPG_O never writes it. The late copy keeps the pipeline off the side request path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_wr_q <= '0;
    end else begin
      pend_wr_q <= tp_h4_pend_wr_i;
    end
  end

  // Side port candidates: install writes, and Upgrade reads behind pending row writes
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int i = 0; i < Mshrs; i++) begin
        wr_cand[b][i] = entry_i[i].valid && (entry_i[i].phase == MPH_INSTALL) && !entry_i[i].err &&
                        !entry_i[i].wr_done[b] && !copy_block[i];
        rd_cand[b][i] = entry_i[i].valid && (entry_i[i].phase == MPH_ORDERED) &&
                        (entry_i[i].req == MREQ_UPGRADE) && !entry_i[i].rd_sent[b];
        for (int p = 0; p < PendWrites; p++) begin
          if (pend_wr_q[p].valid && (pend_wr_q[p].bank == 1'(b)) &&
              (pend_wr_q[p].set == set_of_line(
                  entry_i[i].line
              )) && (pend_wr_q[p].way == entry_i[i].way)) begin
            rd_cand[b][i] = 1'b0;
          end
        end
      end
    end
  end

  // Writes are picked apart from the reads, so the write data never waits on the pending row
  // writes of the pipeline, which gate only the reads
  for (genvar b = 0; b < Banks; b++) begin : gen_side
    tsd_rr_arb #(
        .N(Mshrs)
    ) u_side_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (wr_cand[b]),
        .prio_i  ('0),
        .gnt_o   (wr_pick[b]),
        .accept_i(h4_mf_side_gnt_i[b] && !side_hold_q[b].valid && (wr_cand[b] != '0))
    );

    always_comb begin
      wr_idx[b] = '0;
      for (int i = 0; i < Mshrs; i++) begin
        if (wr_pick[b][i]) begin
          wr_idx[b] = MshrW'(i);
        end
      end
      rd_any[b] = rd_cand[b] != '0;
      rd_idx[b] = '0;
      for (int i = Mshrs - 1; i >= 0; i--) begin
        if (rd_cand[b][i]) begin
          rd_idx[b] = MshrW'(i);
        end
      end
    end

    // Hold a refused request until its grant
    always_comb begin
      data_idx[b]   = side_hold_q[b].valid ? side_hold_q[b].idx : wr_idx[b];
      data_valid[b] = side_hold_q[b].valid ? side_hold_write_q[b] : (wr_cand[b] != '0);
      if (side_hold_q[b].valid) begin
        side_idx[b] = side_hold_q[b].idx;
      end else if (wr_cand[b] != '0) begin
        side_idx[b] = wr_idx[b];
      end else begin
        side_idx[b] = rd_idx[b];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        side_hold_q[b]       <= '0;
        side_hold_write_q[b] <= 1'b0;
      end else begin
        side_hold_q[b].valid <= mf_h4_side_req_o[b].valid && !h4_mf_side_gnt_i[b];
        side_hold_q[b].idx   <= side_idx[b];
        side_hold_write_q[b] <= mf_h4_side_req_o[b].write;
      end
    end

    always_comb begin
      mf_h4_side_req_o[b]       = '0;
      mf_h4_side_req_o[b].valid = (wr_cand[b] != '0) || rd_any[b] || side_hold_q[b].valid;
      mf_h4_side_req_o[b].write = entry_i[side_idx[b]].phase == MPH_INSTALL;
      mf_h4_side_req_o[b].tag   = tag_of_line(entry_i[side_idx[b]].line);
      mf_h4_side_req_o[b].set   = set_of_line(entry_i[side_idx[b]].line);
      mf_h4_side_req_o[b].way   = entry_i[side_idx[b]].way;
      if (data_valid[b]) begin
        for (int w = 0; w < BeatWords; w++) begin
          mf_h4_side_req_o[b].data[w*WordW+:WordW] = lb_i[data_idx[b]][{1'(b), 2'(w)}];
          mf_h4_side_req_o[b].poison[w]            = lb_poison_i[data_idx[b]][{1'(b), 2'(w)}];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_pend_q[b] <= '0;
      end else begin
        rd_pend_q[b].valid <= h4_mf_side_gnt_i[b] && !mf_h4_side_req_o[b].write;
        if (h4_mf_side_gnt_i[b]) begin
          rd_pend_q[b].idx <= side_idx[b];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      for (int b = 0; b < Banks; b++) begin
        wr_gnt_o[i][b]  = h4_mf_side_gnt_i[b] && mf_h4_side_req_o[b].write &&
                        (side_idx[b] == MshrW'(i));
        rd_gnt_o[i][b]  = h4_mf_side_gnt_i[b] && !mf_h4_side_req_o[b].write &&
                        (side_idx[b] == MshrW'(i));
        rd_done_o[i][b] = (rd_pend_q[b].valid && (rd_pend_q[b].idx == MshrW'(i))) || zero_fill_i[i];
      end
    end
  end

  // Install one final state a cycle once both half lines are written
  always_comb begin
    inst_valid = 1'b0;
    inst_idx   = '0;
    for (int i = Mshrs - 1; i >= 0; i--) begin
      inst_cand[i] = entry_i[i].valid && (entry_i[i].phase == MPH_INSTALL) &&
                     (entry_i[i].err || (entry_i[i].wr_done == '1));
      if (inst_cand[i]) begin
        inst_valid = 1'b1;
        inst_idx   = MshrW'(i);
      end
    end
  end

  always_comb begin
    if (entry_i[inst_idx].err) begin
      inst_state = LS_I;
    end else if (chain_i[inst_idx]) begin
      inst_state = LS_UPG_S;
    end else if (entry_i[inst_idx].req == MREQ_SHARED) begin
      inst_state = entry_i[inst_idx].shared ? LS_S : (stored_i[inst_idx] ? LS_M : LS_E);
    end else if (entry_i[inst_idx].req == MREQ_UNIQUE) begin
      inst_state = (stored_i[inst_idx] || entry_i[inst_idx].owner) ? LS_M : LS_E;
    end else begin
      inst_state = LS_M;
    end
  end

  for (genvar i = 0; i < Mshrs; i++) begin : gen_free
    assign free_o[i]  = inst_valid && (inst_idx == MshrW'(i));
    assign rearm_o[i] = free_o[i] && chain_i[i];
  end

  always_comb begin
    mf_tp_state_wr_o        = '0;
    mf_tp_state_wr_o.valid  = inst_valid && !req_is_cbo(entry_i[inst_idx].req);
    mf_tp_state_wr_o.set    = set_of_line(entry_i[inst_idx].line);
    mf_tp_state_wr_o.way    = entry_i[inst_idx].way;
    mf_tp_state_wr_o.state  = inst_state;

    mf_tp_install_o         = '0;
    mf_tp_install_o.valid   = inst_valid;
    mf_tp_install_o.idx     = inst_idx;
    mf_tp_install_o.line    = entry_i[inst_idx].line;

    mf_l1_wake_o            = '0;
    mf_l1_wake_o.mshr_free  = inst_valid && !chain_i[inst_idx];
    mf_l1_wake_o.line_valid = inst_valid;
    mf_l1_wake_o.line       = entry_i[inst_idx].line;
  end

endmodule
