// L2 client of the AXI4 read and write engines

module tsd_l2_axi
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Banks
    input  l2_rd_req_t  [L2Banks-1:0] bank_axi_rd_i,
    output logic        [L2Banks-1:0] axi_bank_rd_ready_o,
    output l2_rd_beat_t [L2Banks-1:0] axi_bank_rd_o,
    input  l2_wr_beat_t [L2Banks-1:0] bank_axi_wr_i,
    output logic        [L2Banks-1:0] axi_bank_wr_ready_o,
    output l2_wr_rsp_t  [L2Banks-1:0] axi_bank_wrsp_o,

    // AXI errors, logged as the AXI port's
    output err_event_t axi_regs_err_o,

    // AXI4 master
    output axi_req_t l2_axi_req_o,
    input  axi_rsp_t axi_l2_rsp_i
);

  localparam int unsigned Slots = 1 << AxiIdW;

  typedef struct packed {
    logic [AxiIdW-1:0] slot;
    logic              err;
    logic              decerr;
  } done_t;

  // Read side
  logic        [        L2Banks-1:0] rd_valid;
  logic        [        L2Banks-1:0] rd_gnt;
  l2_rd_req_t                        rd_sel;
  logic                              read_ready;
  logic                              read_done;
  done_t                             read_done_info;
  logic        [BeatWords+BeatW-1:0] buf_data;
  logic                              slot_err;
  logic                              r_take;
  logic        [          Slots-1:0] r_beat_q;
  logic        [        L2Banks-1:0] beat_valid_q;
  (* dont_touch = "true" *)
  l2_rd_beat_t [L2Banks-1:0]         beat_q;
  axi_req_t                          read_axi_req;

  // Write side
  logic        [        L2Banks-1:0] wr_valid;
  logic        [        L2Banks-1:0] wr_gnt;
  l2_wr_beat_t                       wr_sel;
  logic                              write_ready;
  logic                              wr_take;
  logic                              write_done;
  done_t                             write_done_info;
  axi_req_t                          write_axi_req;

  // Error log
  logic                              rd_log_hold;
  logic                              wr_log_hold;
  logic        [      LineAddrW-1:0] rd_line_q       [Slots];
  logic        [      LineAddrW-1:0] wr_line_q       [Slots];

  // ---------------------------------------------------------------------------------------------
  // Reads

  // Pass one bank's line read to the engine at a time
  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      rd_valid[b] = bank_axi_rd_i[b].valid;
    end
  end

  tsd_l2_pick #(
      .N(L2Banks)
  ) u_rd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rd_valid),
      .ready_i(read_ready),
      .keep_i (1'b0),
      .gnt_o  (rd_gnt)
  );

  always_comb begin
    rd_sel = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (rd_gnt[b]) begin
        rd_sel = bank_axi_rd_i[b];
      end
    end
  end

  assign axi_bank_rd_ready_o = rd_gnt & {L2Banks{read_ready}};

  // Remember each slot's line for the error log
  always_ff @(posedge clk_i) begin
    if (rd_sel.valid && read_ready) begin
      rd_line_q[rd_sel.id] <= rd_sel.line;
    end
  end

  tsd_axi_read u_axi_read (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .client_read_valid_i      (rd_sel.valid),
      .read_client_ready_o      (read_ready),
      .client_read_slot_i       (rd_sel.id),
      .client_read_line_i       (rd_sel.line),
      .client_read_hold_i       (rd_log_hold),
      .read_client_done_o       (read_done),
      .read_client_done_slot_o  (read_done_info.slot),
      .read_client_done_err_o   (read_done_info.err),
      .read_client_done_decerr_o(read_done_info.decerr),
      .client_read_buf_en_i     (1'b0),
      .client_read_buf_addr_i   ('0),
      .read_client_buf_data_o   (buf_data),
      .client_read_err_slot_i   ('0),
      .read_client_slot_err_o   (slot_err),
      .read_axi_req_o           (read_axi_req),
      .axi_read_rsp_i           (axi_l2_rsp_i)
  );

  // Pass each read beat to its bank as it arrives. The engine's line buffer is not read, so an
  // MSHR sees its line one beat at a time, each with its own RRESP, and gathers the error.
  assign r_take = axi_l2_rsp_i.r_valid && l2_axi_req_o.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_beat_q <= '0;
    end else if ((rd_sel.valid && read_ready) || r_take) begin
      if (rd_sel.valid && read_ready) begin
        r_beat_q[rd_sel.id] <= 1'b0;
      end
      if (r_take) begin
        r_beat_q[axi_l2_rsp_i.r.id] <= !r_beat_q[axi_l2_rsp_i.r.id];
      end
    end
  end

  // Decode the bank before the register, so that the beats leave it with no logic behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < L2Banks; b++) begin
        beat_valid_q[b] <= r_take && (axi_l2_rsp_i.r.id[AxiIdW-1-:L2BankW] == L2BankW'(b));
      end
    end
  end

  // Register the beat once per bank, so that each copy drives one bank's outputs alone. The
  // beats have 15% of the period on this side, which one register behind a shared buffer tree
  // missed at the slow corner.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (r_take) begin
        beat_q[b].valid  <= 1'b1;
        beat_q[b].id     <= axi_l2_rsp_i.r.id;
        beat_q[b].beat   <= r_beat_q[axi_l2_rsp_i.r.id];
        beat_q[b].resp   <= axi_l2_rsp_i.r.resp;
        beat_q[b].poison <= BeatWords'(axi_l2_rsp_i.r.user);
        beat_q[b].data   <= axi_l2_rsp_i.r.data;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      axi_bank_rd_o[b]       = beat_q[b];
      axi_bank_rd_o[b].valid = beat_valid_q[b];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Writes

  // Take one bank's line at a time: beat 0 into the buffer, beat 1 with the line request
  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      wr_valid[b] = bank_axi_wr_i[b].valid;
    end
  end

  tsd_l2_pick #(
      .N(L2Banks)
  ) u_wr_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wr_valid),
      .ready_i(wr_take),
      .keep_i (!wr_sel.beat),
      .gnt_o  (wr_gnt)
  );

  always_comb begin
    wr_sel = '0;
    for (int unsigned b = 0; b < L2Banks; b++) begin
      if (wr_gnt[b]) begin
        wr_sel = bank_axi_wr_i[b];
      end
    end
  end

  assign wr_take             = wr_sel.valid && (!wr_sel.beat || write_ready);
  assign axi_bank_wr_ready_o = wr_gnt & {L2Banks{wr_take}};

  always_ff @(posedge clk_i) begin
    if (wr_take && wr_sel.beat) begin
      wr_line_q[wr_sel.id] <= wr_sel.line;
    end
  end

  tsd_axi_write u_axi_write (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .client_write_beat_valid_i (wr_take),
      .client_write_beat_slot_i  (wr_sel.id),
      .client_write_beat_index_i (wr_sel.beat),
      .client_write_beat_poison_i(wr_sel.poison),
      .client_write_beat_data_i  (wr_sel.data),
      .client_write_valid_i      (wr_take && wr_sel.beat),
      .write_client_ready_o      (write_ready),
      .client_write_slot_i       (wr_sel.id),
      .client_write_line_i       (wr_sel.line),
      .client_write_hold_i       (wr_log_hold),
      .write_client_done_o       (write_done),
      .write_client_done_slot_o  (write_done_info.slot),
      .write_client_done_err_o   (write_done_info.err),
      .write_client_done_decerr_o(write_done_info.decerr),
      .write_axi_req_o           (write_axi_req),
      .axi_write_rsp_i           (axi_l2_rsp_i)
  );

  // Merge the read and write channels
  always_comb begin
    l2_axi_req_o          = write_axi_req;
    l2_axi_req_o.ar       = read_axi_req.ar;
    l2_axi_req_o.ar_valid = read_axi_req.ar_valid;
    l2_axi_req_o.r_ready  = read_axi_req.r_ready;
  end

  // Return each write response to its bank
  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      axi_bank_wrsp_o[b] = '0;
      axi_bank_wrsp_o[b].valid = write_done &&
                                 (write_done_info.slot[AxiIdW-1-:L2BankW] == L2BankW'(b));
      axi_bank_wrsp_o[b].id = write_done_info.slot;
      axi_bank_wrsp_o[b].resp  = !write_done_info.err ? AxiRespOkay :
                                 (write_done_info.decerr ? AxiRespDecerr : AxiRespSlverr);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Error log

  // Log errors; an engine holds its responses while its event waits
  tsd_axi_err_log u_err_log (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axi_log_rd_err_i   (read_done && read_done_info.err),
    .axi_log_rd_decerr_i(read_done_info.decerr),
    .axi_log_rd_line_i  (rd_line_q[read_done_info.slot]),
    .axi_log_wr_err_i   (write_done && write_done_info.err),
    .axi_log_wr_decerr_i(write_done_info.decerr),
    .axi_log_wr_line_i  (wr_line_q[write_done_info.slot]),
    .log_axi_rd_hold_o  (rd_log_hold),
    .log_axi_wr_hold_o  (wr_log_hold),
    .log_regs_err_o     (axi_regs_err_o)
  );

  // The stored beat's valid bit is replaced by the reset one, the engine's line buffer is not
  // read, and each engine drives only its own channels
  logic unused_signals;
  assign unused_signals = ^{beat_q[0].valid, beat_q[1].valid, beat_q[2].valid, beat_q[3].valid, buf_data, slot_err, read_axi_req.aw,
                            read_axi_req.aw_valid, read_axi_req.w, read_axi_req.w_valid,
                            read_axi_req.b_ready, write_axi_req.ar, write_axi_req.ar_valid,
                            write_axi_req.r_ready};

endmodule
