// L1 data array

module tsd_data_array
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // Pipeline port
  input  da_rd_t                            tp_da_rd_s0_i,
  input  da_sel_t                           tp_da_sel_s1_i,
  output da_out_t                           da_tp_out_s2_o,
  input  da_wr_t                            tp_da_wr_s3_i,

  // Side port per bank
  input  da_side_req_t [Banks-1:0]          h4_da_side_req_i,
  output logic         [Banks-1:0]          da_h4_side_gnt_o,
  output da_side_rsp_t [Banks-1:0]          da_h4_side_rsp_o,

  // Errors found by side reads, one event a cycle
  output err_event_t                        da_l1_err_o,
  input  logic                              l1_da_err_ready_i,

  // Error injection
  input  inj_ctrl_t                         regs_da_inj_i,
  output inj_done_t                         da_regs_inj_done_o
);

  localparam int unsigned ErrQueueDepth = 2;

  logic [Banks-1:0]                     bank_read_s0;
  logic [Banks-1:0]                     bank_write_s3;
  logic [Banks-1:0]                     side_valid;
  logic [Banks-1:0]                     side_gnt;
  logic                                 side_enable_q;
  logic [Banks-1:0][RowW-1:0]           side_row;
  logic [Banks-1:0][Ways-1:0]           way_write_s3;
  logic [Banks-1:0][Ways-1:0]           way_side;
  logic [Banks-1:0][Ways-1:0]           way_req;
  logic [Banks-1:0][Ways-1:0]           way_we;
  logic [Banks-1:0][Ways-1:0][IndexW-1:0] way_addr;
  logic [Banks-1:0][Ways-1:0][RowW-1:0] way_wdata;
  logic [Banks-1:0][Ways-1:0][RowW-1:0] way_rdata;

  logic [Banks-1:0]                     bank_write;
  logic [Banks-1:0]                     inj_apply;
  logic [Banks-1:0][RowW-1:0]           inj_row_flip;
  logic                                 inj_fired_q;
  inj_done_t                            inj_done_q;

  logic                                 read_bank_s1_q;
  logic [Banks-1:0]                     side_read_s1_q;
  logic [Banks-1:0][WayW-1:0]           side_way_s1_q;
  logic [Banks-1:0][TagW-1:0]           side_tag_s1_q;
  logic [Banks-1:0][IndexW-1:0]         side_set_s1_q;
  logic [Banks-1:0][RowW-1:0]           side_row_s1;
  logic [Banks-1:0][WordsPerRow-1:0]    side_corrected_s1;
  logic [Banks-1:0][WordsPerRow-1:0]    side_poison_s1;
  logic [Banks-1:0][WordsPerRow-1:0][CheckW-1:0] side_syndrome_s1;

  err_event_t [Banks-1:0]               side_err_s1;
  logic [Banks-1:0]                     err_lost_q;
  logic [Banks-1:0]                     err_in_ready;
  logic [Banks-1:0]                     err_out_valid;
  logic [Banks-1:0]                     err_out_ready;
  err_event_t [Banks-1:0]               err_out;
  logic                                 err_pick_q;
  logic                                 err_pick;

  logic                                 out_valid_s2_q;
  logic [RowSelW-1:0]                   out_word_s2_q;
  logic [RowW-1:0]                      out_row_s2_q;
  logic [CodeW-1:0]                     out_code_s2;

  // Find the banks the pipeline uses this cycle
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_read_s0[b]  = tp_da_rd_s0_i.valid && (tp_da_rd_s0_i.bank == b[0]);
      bank_write_s3[b] = tp_da_wr_s3_i.valid && (tp_da_wr_s3_i.bank == b[0]);
      side_valid[b]    = h4_da_side_req_i[b].valid;
    end
  end

  // Open the side ports one edge after reset, so no transfer is taken in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_enable_q <= 1'b0;
    end else begin
      side_enable_q <= 1'b1;
    end
  end

  // Grant each side port a bank the pipeline leaves free
  assign side_gnt = {Banks{side_enable_q}}
                  & ~bank_read_s0
                  & ~bank_write_s3
                  & side_valid;
  assign da_h4_side_gnt_o = side_gnt;

  // Encode side write data, one codeword per word with its poison bit
  for (genvar b = 0; b < Banks; b++) begin : gen_side_enc
    for (genvar i = 0; i < WordsPerRow; i++) begin : gen_word
      tsd_secded_enc u_enc (
        .data_i  (h4_da_side_req_i[b].data[i*WordW+:WordW]),
        .poison_i(h4_da_side_req_i[b].poison[i]),
        .code_o  (side_row[b][i*CodeW+:CodeW])
      );
    end
  end

  // Flip the armed word in the next write of its bank, once per arm. The mask does not wait
  // for the grant, so the write data path gains only the XOR; a cycle without a write to the
  // bank simply drops it.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic armed;
      armed           = regs_da_inj_i.arm && !inj_fired_q
                     && (regs_da_inj_i.word[WordSelW-1] == b[0]);
      bank_write[b]   = bank_write_s3[b] || (side_gnt[b] && h4_da_side_req_i[b].write);
      inj_apply[b]    = armed && bank_write[b];
      inj_row_flip[b] = '0;
      for (int unsigned i = 0; i < WordsPerRow; i++) begin
        if (armed && (regs_da_inj_i.word[RowSelW-1:0] == RowSelW'(i))) begin
          inj_row_flip[b][i*CodeW+:CodeW] = regs_da_inj_i.flip;
        end
      end
    end
  end

  // Hold the fired flag until the arm falls
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
    end else begin
      inj_fired_q <= regs_da_inj_i.arm && (inj_fired_q || (inj_apply != '0));
    end
  end

  // Report the row that took the flip. The row is taken in every armed cycle, because whether
  // the write happens comes late through the side grant, and only the valid flag waits for it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_done_q <= '0;
    end else begin
      inj_done_q.valid <= inj_apply != '0;
      if (regs_da_inj_i.arm && !inj_fired_q) begin
        inj_done_q.set <= InjSetW'(bank_write_s3[regs_da_inj_i.word[WordSelW-1]]
                                   ? tp_da_wr_s3_i.set
                                   : h4_da_side_req_i[regs_da_inj_i.word[WordSelW-1]].set);
        inj_done_q.way <= InjWayW'(bank_write_s3[regs_da_inj_i.word[WordSelW-1]]
                                   ? tp_da_wr_s3_i.way
                                   : h4_da_side_req_i[regs_da_inj_i.word[WordSelW-1]].way);
      end
    end
  end

  assign da_regs_inj_done_o = inj_done_q;

  // Drive each way array. The S0 read and the S3 write never share a bank (the pipeline keeps
  // them apart), so the late S0 read is applied last, over an address and enable that the S3
  // write and the side port settle early.
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        logic [IndexW-1:0] early_addr;
        logic              early_side;

        way_write_s3[b][w] = bank_write_s3[b] && (tp_da_wr_s3_i.way == WayW'(w));
        early_side         = side_enable_q && !bank_write_s3[b] && side_valid[b]
                          && (h4_da_side_req_i[b].way == WayW'(w));
        way_side[b][w]     = early_side && !bank_read_s0[b];
        way_req[b][w]      = bank_read_s0[b] || way_write_s3[b][w] || early_side;
        way_we[b][w]       = way_write_s3[b][w] || (way_side[b][w] && h4_da_side_req_i[b].write);

        early_addr     = way_write_s3[b][w] ? tp_da_wr_s3_i.set : h4_da_side_req_i[b].set;
        way_addr[b][w] = bank_read_s0[b] ? tp_da_rd_s0_i.set : early_addr;

        // Leave the S0 read out of the write data, which a read ignores, to keep its fan-out low
        way_wdata[b][w] = (way_write_s3[b][w] ? tp_da_wr_s3_i.row : side_row[b]) ^ inj_row_flip[b];
      end
    end
  end

  // Way arrays
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    for (genvar w = 0; w < Ways; w++) begin : gen_way
      tsd_ram_sp #(
        .Depth(Sets),
        .Width(RowW)
      ) u_ram (
        .clk_i  (clk_i),
        .req_i  (way_req[b][w]),
        .we_i   (way_we[b][w]),
        .addr_i (way_addr[b][w]),
        .wdata_i(way_wdata[b][w]),
        .rdata_o(way_rdata[b][w])
      );
    end
  end

  // Track the S0 read bank into S1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_s1_q <= 1'b0;
    end else if (tp_da_rd_s0_i.valid) begin
      read_bank_s1_q <= tp_da_rd_s0_i.bank;
    end
  end

  // Register the selected way's row into S2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_s2_q <= 1'b0;
      out_word_s2_q  <= '0;
    end else begin
      out_valid_s2_q <= tp_da_sel_s1_i.valid;
      if (tp_da_sel_s1_i.valid) begin
        out_word_s2_q <= tp_da_sel_s1_i.word;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tp_da_sel_s1_i.valid) begin
      out_row_s2_q <= way_rdata[read_bank_s1_q][tp_da_sel_s1_i.way];
    end
  end

  // Decode the selected word in S2
  assign out_code_s2 = out_row_s2_q[out_word_s2_q*CodeW+:CodeW];

  tsd_secded_dec u_out_dec (
    .code_i         (out_code_s2),
    .data_o         (da_tp_out_s2_o.word),
    .corrected_o    (da_tp_out_s2_o.corrected),
    .uncorrectable_o(da_tp_out_s2_o.uncorrectable),
    .syndrome_o     (da_tp_out_s2_o.syndrome)
  );

  assign da_tp_out_s2_o.valid = out_valid_s2_q;
  assign da_tp_out_s2_o.row   = out_row_s2_q;

  // Track side reads into the response cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_read_s1_q <= '0;
      side_way_s1_q  <= '0;
      side_tag_s1_q  <= '0;
      side_set_s1_q  <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        side_read_s1_q[b] <= side_gnt[b] && !h4_da_side_req_i[b].write;
        if (side_gnt[b]) begin
          side_way_s1_q[b] <= h4_da_side_req_i[b].way;
          side_tag_s1_q[b] <= h4_da_side_req_i[b].tag;
          side_set_s1_q[b] <= h4_da_side_req_i[b].set;
        end
      end
    end
  end

  // Decode the side read row, flagging each uncorrectable word as poison
  for (genvar b = 0; b < Banks; b++) begin : gen_side_dec
    assign side_row_s1[b] = way_rdata[b][side_way_s1_q[b]];

    for (genvar i = 0; i < WordsPerRow; i++) begin : gen_word
      tsd_secded_dec u_dec (
        .code_i         (side_row_s1[b][i*CodeW+:CodeW]),
        .data_o         (da_h4_side_rsp_o[b].data[i*WordW+:WordW]),
        .corrected_o    (side_corrected_s1[b][i]),
        .uncorrectable_o(side_poison_s1[b][i]),
        .syndrome_o     (side_syndrome_s1[b][i])
      );
    end

    assign da_h4_side_rsp_o[b].valid     = side_read_s1_q[b];
    assign da_h4_side_rsp_o[b].poison    = side_poison_s1[b];
    assign da_h4_side_rsp_o[b].corrected = |side_corrected_s1[b];
  end

  // Report one event per side read: its lowest uncorrectable word, else its lowest corrected one
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      logic [RowSelW-1:0] word;
      logic               uncorrectable;

      word          = '0;
      uncorrectable = |side_poison_s1[b];
      for (int i = WordsPerRow - 1; i >= 0; i--) begin
        if (uncorrectable ? side_poison_s1[b][i] : side_corrected_s1[b][i]) begin
          word = RowSelW'(i);
        end
      end

      side_err_s1[b]          = '0;
      side_err_s1[b].valid    = side_read_s1_q[b] && (side_poison_s1[b] != '0 ||
                                                      side_corrected_s1[b] != '0);
      side_err_s1[b].kind     = uncorrectable ? ERR_ECC_UNCORR : ERR_ECC_CORR;
      side_err_s1[b].origin   = ERR_ORIGIN_COPY;
      side_err_s1[b].addr     = {side_tag_s1_q[b], side_set_s1_q[b], b[0], word, 3'b000};
      side_err_s1[b].syndrome = side_syndrome_s1[b][word];
    end
  end

  // Queue the events per bank. Side reads never wait for the log, so an event that finds its
  // queue full is dropped and the next queued one carries the loss.
  for (genvar b = 0; b < Banks; b++) begin : gen_err_queue
    err_event_t err_push;

    always_comb begin
      err_push      = side_err_s1[b];
      err_push.lost = err_lost_q[b];
    end

    tsd_fifo #(
      .Depth(ErrQueueDepth),
      .Width($bits(err_event_t))
    ) u_err_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (side_err_s1[b].valid && err_in_ready[b]),
      .in_ready_o (err_in_ready[b]),
      .in_data_i  (err_push),
      .out_valid_o(err_out_valid[b]),
      .out_ready_i(err_out_ready[b]),
      .out_data_o (err_out[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_lost_q[b] <= 1'b0;
      end else if (side_err_s1[b].valid) begin
        err_lost_q[b] <= !err_in_ready[b];
      end
    end
  end

  // Alternate between the banks when both hold an event
  always_comb begin
    if (&err_out_valid) begin
      err_pick = !err_pick_q;
    end else begin
      err_pick = err_out_valid[1];
    end
    err_out_ready    = '0;
    err_out_ready[err_pick] = l1_da_err_ready_i;
    da_l1_err_o      = err_out[err_pick];
    da_l1_err_o.valid = err_out_valid[err_pick];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pick_q <= 1'b0;
    end else if (da_l1_err_o.valid && l1_da_err_ready_i) begin
      err_pick_q <= err_pick;
    end
  end

endmodule
