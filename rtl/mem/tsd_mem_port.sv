// AXI4 memory port

module tsd_mem_port
  import tsd_pkg::*;
#(
  // Agents with a slot reservation of their own. The formal harness drives fewer than MaxCores
  // and sizes the reservations to match, because the kill-order record of each agent makes the
  // proofs slow.
  parameter int unsigned RsvAgents = MaxCores
) (
  input logic clk_i,
  input logic rst_ni,

  // Bus agent
  output bus_req_t    mem_bus_req_o,
  input  logic        bus_mem_grant_i,
  input  bus_snoop_t  bus_mem_snoop_i,
  output bus_sresp_t  mem_bus_sresp_o,
  input  bus_commit_t bus_mem_commit_i,
  output bus_beat_t   mem_bus_beat_o,
  input  logic        bus_mem_beat_ready_i,
  input  bus_beat_t   bus_mem_beat_i,
  output bus_cmpl_t   mem_bus_cmpl_o,

  // AXI4 master
  output axi_req_t mem_axi_req_o,
  input  axi_rsp_t axi_mem_rsp_i,

  // Error log
  output err_event_t mem_regs_err_o
);

  // Slots: one line buffer and one AXI ID each, per direction
  localparam int unsigned Slots = 1 << AxiIdW;
  localparam int unsigned SlotW = AxiIdW;
  localparam int unsigned BufRowW = BeatWords + BeatW;
  localparam int unsigned StageNum = 4;

  // Slot reservations, one per L1 and direction, hold a slot from this many cycles after the kill
  localparam int unsigned RsvHoldCycles = 96;
  localparam int unsigned RsvIdleCycles = 511;
  localparam int unsigned HoldsW = $clog2(RsvAgents + 1);
  localparam int unsigned FreeW = $clog2(Slots + 1);

  typedef struct packed {
    logic              valid;
    logic [TxnIdW-1:0] tid;
    logic              kill;
    logic              rd;
    logic              wr;
    logic              cbo;
    logic              rsv;
    logic [SlotW-1:0]  slot;
  } snoop_stage_t;

  function automatic logic [SlotW-1:0] first_free(input logic [Slots-1:0] free);
    logic [SlotW-1:0] index;
    index = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (free[i]) begin
        index = SlotW'(i);
      end
    end
    return index;
  endfunction

  // Snoop side
  logic                              snoop_rd_t;
  logic                              snoop_wr_t;
  logic                              snoop_cbo_t;
  logic         [         SlotW-1:0] rd_pick_t;
  logic         [         SlotW-1:0] wr_pick_t;
  logic                              rd_take_t;
  logic                              wr_take_t;
  logic         [         FreeW-1:0] rd_free_count;
  logic         [         FreeW-1:0] wr_free_count;
  logic                              rd_want_t;
  logic                              wr_want_t;
  snoop_stage_t                      stage_t;
  snoop_stage_t                      stage_q          [StageNum];
  snoop_stage_t                      stage_c;
  logic                              commit_ok_c;
  logic                              rd_go_c;
  logic                              rd_drop_c;
  logic                              wr_go_c;
  logic                              wr_drop_c;
  logic                              rd_rsv_done_c;
  logic                              wr_rsv_done_c;

  // Reservations of the next free slot
  logic                              rd_rsv_match_t;
  logic                              wr_rsv_match_t;
  logic                              rd_rsv_own_t;
  logic                              wr_rsv_own_t;
  logic                              rd_rsv_wait_t;
  logic                              wr_rsv_wait_t;
  logic         [        HoldsW-1:0] rd_rsv_holds;
  logic         [        HoldsW-1:0] wr_rsv_holds;
  logic         [        HoldsW-1:0] rd_rsv_ahead;
  logic         [        HoldsW-1:0] wr_rsv_ahead;
  logic                              rd_rsv_set_t;
  logic                              wr_rsv_set_t;
  logic         [     RsvAgents-1:0] rd_rsv_expire;
  logic         [     RsvAgents-1:0] wr_rsv_expire;
  logic         [     RsvAgents-1:0] rd_rsv_gone;
  logic         [     RsvAgents-1:0] wr_rsv_gone;

  // Slot state
  logic         [         Slots-1:0] rd_free_q;
  logic         [         Slots-1:0] wr_free_q;
  logic         [        TxnIdW-1:0] rd_tid_q         [   Slots];
  logic         [     LineAddrW-1:0] rd_line_q        [   Slots];
  logic         [     LineAddrW-1:0] wr_line_q        [   Slots];
  logic         [        AgentW-1:0] wr_dst_q         [   Slots];
  logic         [       SrcTagW-1:0] wr_src_tag_q     [   Slots];
  logic         [        TxnIds-1:0] wb_map_valid_q;
  logic         [         SlotW-1:0] wb_map_slot_q    [  TxnIds];

  // Read path
  logic                              ar_push;
  logic                              ar_queue_ready;
  logic                              r_done;
  logic         [         SlotW-1:0] r_done_slot;
  logic                              r_line_err;
  logic                              r_line_decerr;
  logic                              r_logs;
  logic                              send_slot_err;
  logic                              rd_done;
  logic                              send_buf_en;
  logic         [           SlotW:0] send_buf_addr;
  logic         [         SlotW-1:0] send_slot;
  logic         [         SlotW-1:0] send_done_slot;
  logic         [       BufRowW-1:0] rbuf_rd_data;
  axi_req_t                          read_axi_req;

  // Write path
  logic                              bin_valid_q;
  bus_beat_t                         bin_q;
  logic                              bin_hit;
  logic         [         SlotW-1:0] bin_slot;
  logic                              wr_done;
  logic                              wq_push;
  logic                              wq_ready;
  logic                              b_take;
  logic         [         SlotW-1:0] b_slot;
  logic                              b_err;
  logic                              b_decerr;
  axi_req_t                          write_axi_req;

  // Completions and error log
  bus_cmpl_t                         cmpl_q;
  logic                              rd_log_hold;
  logic                              wr_log_hold;

  // Leave the request channel idle, because this build issues no bus requests
  assign mem_bus_req_o = '0;

  // ---------------------------------------------------------------------------------------------
  // Reservation at the broadcast

  // Classify the broadcast
  assign snoop_rd_t  = bus_mem_snoop_i.valid &&
                       ((bus_mem_snoop_i.cmd == CMD_READ_SHARED) ||
                        (bus_mem_snoop_i.cmd == CMD_READ_UNIQUE));
  assign snoop_cbo_t = (bus_mem_snoop_i.cmd == CMD_CLEAN_SHARED) ||
                       (bus_mem_snoop_i.cmd == CMD_CLEAN_INVALID) ||
                       (bus_mem_snoop_i.cmd == CMD_BACK_INVALIDATE);
  assign snoop_wr_t  = bus_mem_snoop_i.valid &&
                       ((bus_mem_snoop_i.cmd == CMD_WRITE_BACK) || snoop_cbo_t);

  // Pick free slots
  assign rd_pick_t = first_free(rd_free_q);
  assign wr_pick_t = first_free(wr_free_q);

  // Count free slots
  always_comb begin
    rd_free_count = '0;
    wr_free_count = '0;
    for (int unsigned i = 0; i < Slots; i++) begin
      rd_free_count += FreeW'(rd_free_q[i]);
      wr_free_count += FreeW'(wr_free_q[i]);
    end
  end

  // Keep a free slot for each reservation that has waited RsvHoldCycles. A request without one
  // takes a slot only while more are free than are held, so the slots that free next wait for
  // the reserved requesters' retries. The hold starts late because a slot kept idle for every
  // kill costs a few percent of the stream bandwidth. A request is also killed while an older
  // killed request of its L1 waits, so that the reservation passes on in kill order. A held
  // requester takes a slot while more are free than older held reservations still need, so the
  // held ones are served in the order of their holds.
  assign rd_take_t = snoop_rd_t && (rd_free_count != '0) && !rd_rsv_wait_t &&
                     (rd_rsv_own_t ? (rd_free_count > FreeW'(rd_rsv_ahead)) :
                                     (rd_free_count > FreeW'(rd_rsv_holds)));
  assign wr_take_t = snoop_wr_t && (wr_free_count != '0) && !wr_rsv_wait_t &&
                     (wr_rsv_own_t ? (wr_free_count > FreeW'(wr_rsv_ahead)) :
                                     (wr_free_count > FreeW'(wr_rsv_holds)));
  assign rd_want_t = snoop_rd_t && !rd_take_t;
  assign wr_want_t = snoop_wr_t && !wr_take_t;

  always_comb begin
    stage_t       = '0;
    stage_t.valid = bus_mem_snoop_i.valid;
    stage_t.tid   = bus_mem_snoop_i.tid;
    stage_t.kill  = rd_want_t || wr_want_t;
    stage_t.rd    = rd_take_t;
    stage_t.wr    = wr_take_t;
    stage_t.cbo   = snoop_cbo_t;
    stage_t.rsv   = (rd_rsv_match_t && rd_take_t) || (wr_rsv_match_t && wr_take_t);
    stage_t.slot  = snoop_rd_t ? rd_pick_t : wr_pick_t;
  end

  // Carry the reservation to the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < StageNum; i++) begin
        stage_q[i] <= '0;
      end
    end else begin
      stage_q[0] <= stage_t;
      for (int i = 1; i < StageNum; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  // Answer at T+3: kill only when no slot was free
  always_comb begin
    mem_bus_sresp_o       = '0;
    mem_bus_sresp_o.valid = stage_q[2].valid;
    mem_bus_sresp_o.tid   = stage_q[2].tid;
    mem_bus_sresp_o.kill  = stage_q[2].kill;
  end

  // Decide at the commit
  assign stage_c     = stage_q[StageNum-1];
  assign commit_ok_c = bus_mem_commit_i.valid && !bus_mem_commit_i.killed;
  assign rd_go_c     = stage_c.rd && commit_ok_c && !bus_mem_commit_i.owner;
  assign rd_drop_c   = stage_c.rd && !rd_go_c;
  assign wr_go_c     = stage_c.wr && commit_ok_c && (!stage_c.cbo || bus_mem_commit_i.owner);
  assign wr_drop_c   = stage_c.wr && !wr_go_c;

  // Release a reservation once its requester's transaction commits. A transaction killed by
  // another agent keeps the reservation for its retry.
  assign rd_rsv_done_c = stage_c.rd && stage_c.rsv && commit_ok_c;
  assign wr_rsv_done_c = stage_c.wr && stage_c.rsv && commit_ok_c;

  // ---------------------------------------------------------------------------------------------
  // Reservation of the next free slot

  tsd_slot_rsv #(
    .Agents    (RsvAgents),
    .HoldCycles(RsvHoldCycles),
    .IdleCycles(RsvIdleCycles)
  ) u_rd_rsv (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .client_rsv_valid_i       (snoop_rd_t),
    .client_rsv_src_i         (bus_mem_snoop_i.src),
    .client_rsv_src_tag_i     (bus_mem_snoop_i.src_tag),
    .client_rsv_line_i        (bus_mem_snoop_i.line),
    .client_rsv_cmd_i         (bus_mem_snoop_i.cmd),
    .client_rsv_want_i        (rd_want_t),
    .client_rsv_take_i        (rd_take_t),
    .client_rsv_seen_i        (bus_mem_snoop_i.valid),
    .client_rsv_seen_src_i    (bus_mem_snoop_i.src),
    .client_rsv_seen_src_tag_i(bus_mem_snoop_i.src_tag),
    .client_rsv_done_i        (rd_rsv_done_c),
    .client_rsv_commit_i      (bus_mem_commit_i),
    .rsv_client_match_o       (rd_rsv_match_t),
    .rsv_client_hold_o        (rd_rsv_own_t),
    .rsv_client_wait_o        (rd_rsv_wait_t),
    .rsv_client_holds_o       (rd_rsv_holds),
    .rsv_client_ahead_o       (rd_rsv_ahead),
    .rsv_client_set_o         (rd_rsv_set_t),
    .rsv_client_expire_o      (rd_rsv_expire),
    .rsv_client_gone_o        (rd_rsv_gone)
  );

  tsd_slot_rsv #(
    .Agents    (RsvAgents),
    .HoldCycles(RsvHoldCycles),
    .IdleCycles(RsvIdleCycles)
  ) u_wr_rsv (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .client_rsv_valid_i       (snoop_wr_t),
    .client_rsv_src_i         (bus_mem_snoop_i.src),
    .client_rsv_src_tag_i     (bus_mem_snoop_i.src_tag),
    .client_rsv_line_i        (bus_mem_snoop_i.line),
    .client_rsv_cmd_i         (bus_mem_snoop_i.cmd),
    .client_rsv_want_i        (wr_want_t),
    .client_rsv_take_i        (wr_take_t),
    .client_rsv_seen_i        (bus_mem_snoop_i.valid),
    .client_rsv_seen_src_i    (bus_mem_snoop_i.src),
    .client_rsv_seen_src_tag_i(bus_mem_snoop_i.src_tag),
    .client_rsv_done_i        (wr_rsv_done_c),
    .client_rsv_commit_i      (bus_mem_commit_i),
    .rsv_client_match_o       (wr_rsv_match_t),
    .rsv_client_hold_o        (wr_rsv_own_t),
    .rsv_client_wait_o        (wr_rsv_wait_t),
    .rsv_client_holds_o       (wr_rsv_holds),
    .rsv_client_ahead_o       (wr_rsv_ahead),
    .rsv_client_set_o         (wr_rsv_set_t),
    .rsv_client_expire_o      (wr_rsv_expire),
    .rsv_client_gone_o        (wr_rsv_gone)
  );

  // Track free read slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_free_q <= '1;
    end else if (rd_take_t || rd_drop_c || rd_done) begin
      if (rd_take_t) begin
        rd_free_q[rd_pick_t] <= 1'b0;
      end
      if (rd_drop_c) begin
        rd_free_q[stage_c.slot] <= 1'b1;
      end
      if (rd_done) begin
        rd_free_q[send_done_slot] <= 1'b1;
      end
    end
  end

  // Track free write slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_free_q <= '1;
    end else if (wr_take_t || wr_drop_c || wr_done) begin
      if (wr_take_t) begin
        wr_free_q[wr_pick_t] <= 1'b0;
      end
      if (wr_drop_c) begin
        wr_free_q[stage_c.slot] <= 1'b1;
      end
      if (wr_done) begin
        wr_free_q[b_slot] <= 1'b1;
      end
    end
  end

  // Record the transaction in its slot
  always_ff @(posedge clk_i) begin
    if (rd_take_t) begin
      rd_tid_q[rd_pick_t]  <= bus_mem_snoop_i.tid;
      rd_line_q[rd_pick_t] <= bus_mem_snoop_i.line;
    end
    if (wr_take_t) begin
      wr_line_q[wr_pick_t]    <= bus_mem_snoop_i.line;
      wr_dst_q[wr_pick_t]     <= bus_mem_snoop_i.src;
      wr_src_tag_q[wr_pick_t] <= bus_mem_snoop_i.src_tag;
    end
  end

  // Map the transaction ID to its write slot until the last beat arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_map_valid_q <= '0;
    end else if (wr_go_c || wq_push) begin
      if (wq_push) begin
        wb_map_valid_q[bin_q.tid] <= 1'b0;
      end
      if (wr_go_c) begin
        wb_map_valid_q[bus_mem_commit_i.tid] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_go_c) begin
      wb_map_slot_q[bus_mem_commit_i.tid] <= stage_c.slot;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read path

  // Fetch committed reads
  assign ar_push = rd_go_c;

  tsd_axi_read u_axi_read (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .client_read_valid_i      (ar_push),
    .read_client_ready_o      (ar_queue_ready),
    .client_read_slot_i       (stage_c.slot),
    .client_read_line_i       (rd_line_q[stage_c.slot]),
    .client_read_hold_i       (rd_log_hold),
    .read_client_done_o       (r_done),
    .read_client_done_slot_o  (r_done_slot),
    .read_client_done_err_o   (r_line_err),
    .read_client_done_decerr_o(r_line_decerr),
    .client_read_buf_en_i     (send_buf_en),
    .client_read_buf_addr_i   (send_buf_addr),
    .read_client_buf_data_o   (rbuf_rd_data),
    .client_read_err_slot_i   (send_slot),
    .read_client_slot_err_o   (send_slot_err),
    .read_axi_req_o           (read_axi_req),
    .axi_read_rsp_i           (axi_mem_rsp_i)
  );

  assign r_logs = r_done && r_line_err;

  // Send each line to the bus once both beats are in
  tsd_mem_send u_send (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .read_send_done_i     (r_done),
    .read_send_done_slot_i(r_done_slot),
    .send_read_buf_en_o   (send_buf_en),
    .send_read_buf_addr_o (send_buf_addr),
    .read_send_buf_data_i (rbuf_rd_data),
    .send_port_slot_o     (send_slot),
    .read_send_slot_err_i (send_slot_err),
    .port_send_tid_i      (rd_tid_q[send_slot]),
    .send_port_done_o     (rd_done),
    .send_port_done_slot_o(send_done_slot),
    .mem_bus_beat_o       (mem_bus_beat_o),
    .bus_mem_beat_ready_i (bus_mem_beat_ready_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Write path

  // Register the broadcast beat and find its write slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= bus_mem_beat_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bus_mem_beat_i.valid) begin
      bin_q <= bus_mem_beat_i;
    end
  end

  assign bin_hit  = bin_valid_q && wb_map_valid_q[bin_q.tid];
  assign bin_slot = wb_map_slot_q[bin_q.tid];

  // Write the line out once both beats are in
  assign wq_push  = bin_hit && bin_q.beat;

  tsd_axi_write u_axi_write (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .client_write_beat_valid_i (bin_hit),
    .client_write_beat_slot_i  (bin_slot),
    .client_write_beat_index_i (bin_q.beat),
    .client_write_beat_poison_i(bin_q.poison),
    .client_write_beat_data_i  (bin_q.data),
    .client_write_valid_i      (wq_push),
    .write_client_ready_o      (wq_ready),
    .client_write_slot_i       (bin_slot),
    .client_write_line_i       (wr_line_q[bin_slot]),
    .client_write_hold_i       (wr_log_hold),
    .write_client_done_o       (b_take),
    .write_client_done_slot_o  (b_slot),
    .write_client_done_err_o   (b_err),
    .write_client_done_decerr_o(b_decerr),
    .write_axi_req_o           (write_axi_req),
    .axi_write_rsp_i           (axi_mem_rsp_i)
  );

  assign wr_done = b_take;

  // Merge the read and write channels
  always_comb begin
    mem_axi_req_o          = write_axi_req;
    mem_axi_req_o.ar       = read_axi_req.ar;
    mem_axi_req_o.ar_valid = read_axi_req.ar_valid;
    mem_axi_req_o.r_ready  = read_axi_req.r_ready;
  end

  // Acknowledge the written line to its requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_q <= '0;
    end else begin
      cmpl_q.valid <= b_take;
      if (b_take) begin
        cmpl_q.dst     <= wr_dst_q[b_slot];
        cmpl_q.src_tag <= wr_src_tag_q[b_slot];
        cmpl_q.err     <= b_err;
      end
    end
  end

  assign mem_bus_cmpl_o = cmpl_q;

  // ---------------------------------------------------------------------------------------------
  // Error log

  // Log read errors at a line's last beat and write errors at the response
  tsd_axi_err_log u_err_log (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .axi_log_rd_err_i   (r_logs),
    .axi_log_rd_decerr_i(r_line_decerr),
    .axi_log_rd_line_i  (rd_line_q[r_done_slot]),
    .axi_log_wr_err_i   (b_take && b_err),
    .axi_log_wr_decerr_i(b_decerr),
    .axi_log_wr_line_i  (wr_line_q[b_slot]),
    .log_axi_rd_hold_o  (rd_log_hold),
    .log_axi_wr_hold_o  (wr_log_hold),
    .log_regs_err_o     (mem_regs_err_o)
  );

  // Tie off what only the bound checker and monitors read. The grant never comes because no
  // request is made, write data from the bus carries no error, and the queues are sized for
  // every slot so they are never full.
  logic unused_inputs;
  assign unused_inputs = ^{bus_mem_grant_i, bin_q.valid, bin_q.err, bus_mem_commit_i.src_tag,
                           bus_mem_commit_i.cmd, bus_mem_commit_i.line, bus_mem_commit_i.shared, stage_c.valid, stage_c.tid, stage_c.kill,
                           ar_queue_ready, wq_ready, rd_rsv_set_t,
                           wr_rsv_set_t, rd_rsv_expire, wr_rsv_expire, rd_rsv_gone, wr_rsv_gone};

  // Each engine drives only its own channels
  logic unused_channels;
  assign unused_channels = ^{read_axi_req.aw, read_axi_req.aw_valid, read_axi_req.w,
                             read_axi_req.w_valid, read_axi_req.b_ready, write_axi_req.ar,
                             write_axi_req.ar_valid, write_axi_req.r_ready};

endmodule
