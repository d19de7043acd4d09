// AXI4 memory port

module tsd_mem_port
  import tsd_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Bus agent
  output bus_req_t                         mem_bus_req_o,
  input  logic                             bus_mem_grant_i,
  input  bus_snoop_t                       bus_mem_snoop_i,
  output bus_sresp_t                       mem_bus_sresp_o,
  input  bus_commit_t                      bus_mem_commit_i,
  output bus_beat_t                        mem_bus_beat_o,
  input  logic                             bus_mem_beat_ready_i,
  input  bus_beat_t                        bus_mem_beat_i,
  output bus_cmpl_t                        mem_bus_cmpl_o,

  // AXI4 master
  output logic [AxiIdW-1:0]                axi_awid_o,
  output logic [AxiAddrW-1:0]              axi_awaddr_o,
  output logic [7:0]                       axi_awlen_o,
  output logic [2:0]                       axi_awsize_o,
  output logic [1:0]                       axi_awburst_o,
  output logic                             axi_awlock_o,
  output logic [3:0]                       axi_awcache_o,
  output logic [2:0]                       axi_awprot_o,
  output logic [3:0]                       axi_awqos_o,
  output logic                             axi_awvalid_o,
  input  logic                             axi_awready_i,
  output logic [AxiDataW-1:0]              axi_wdata_o,
  output logic [AxiStrbW-1:0]              axi_wstrb_o,
  output logic                             axi_wlast_o,
  output logic [AxiUserW-1:0]              axi_wuser_o,
  output logic                             axi_wvalid_o,
  input  logic                             axi_wready_i,
  input  logic [AxiIdW-1:0]                axi_bid_i,
  input  logic [1:0]                       axi_bresp_i,
  input  logic                             axi_bvalid_i,
  output logic                             axi_bready_o,
  output logic [AxiIdW-1:0]                axi_arid_o,
  output logic [AxiAddrW-1:0]              axi_araddr_o,
  output logic [7:0]                       axi_arlen_o,
  output logic [2:0]                       axi_arsize_o,
  output logic [1:0]                       axi_arburst_o,
  output logic                             axi_arlock_o,
  output logic [3:0]                       axi_arcache_o,
  output logic [2:0]                       axi_arprot_o,
  output logic [3:0]                       axi_arqos_o,
  output logic                             axi_arvalid_o,
  input  logic                             axi_arready_i,
  input  logic [AxiIdW-1:0]                axi_rid_i,
  input  logic [AxiDataW-1:0]              axi_rdata_i,
  input  logic [1:0]                       axi_rresp_i,
  input  logic                             axi_rlast_i,
  input  logic [AxiUserW-1:0]              axi_ruser_i,
  input  logic                             axi_rvalid_i,
  output logic                             axi_rready_o,

  // Error log
  output err_event_t                       mem_regs_err_o
);

  // Slots: one line buffer and one AXI ID each, per direction
  localparam int unsigned Slots     = 32;
  localparam int unsigned SlotW     = AxiIdW;
  localparam int unsigned BufDepth  = Slots * BeatsPerLine;
  localparam int unsigned BufRowW   = BeatWords + BeatW;
  localparam int unsigned StageNum  = 4;
  localparam int unsigned OutDepth  = 4;
  localparam int unsigned OutCountW = 3;
  localparam int unsigned AddrQW    = SlotW + LineAddrW;

  // AXI burst attributes of a line
  localparam logic [7:0] AxiLenLine     = 8'd1;
  localparam logic [2:0] AxiSizeBeat    = 3'd5;
  localparam logic [1:0] AxiBurstIncr   = 2'b01;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam logic [2:0] AxiProtData    = 3'b000;
  localparam logic [1:0] AxiRespDecerr  = 2'b11;

  typedef struct packed {
    logic              valid;
    logic [TxnIdW-1:0] tid;
    logic              kill;
    logic              rd;
    logic              wr;
    logic              cbo;
    logic [SlotW-1:0]  slot;
  } snoop_stage_t;

  typedef struct packed {
    logic [SlotW-1:0]     id;
    logic                 err;
    logic                 decerr;
    logic [AxiUserW-1:0]  poison;
    logic [AxiDataW-1:0]  data;
  } r_stage_t;

  typedef struct packed {
    logic              valid;
    logic [TxnIdW-1:0] tid;
    logic              beat;
    logic              err;
  } send_meta_t;

  typedef struct packed {
    logic              valid;
    logic              last;
  } w_meta_t;

  typedef struct packed {
    logic                 last;
    logic [AxiUserW-1:0]  poison;
    logic [AxiDataW-1:0]  data;
  } w_beat_t;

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

  logic running_q;

  // Snoop side
  logic               snoop_rd_t;
  logic               snoop_wr_t;
  logic               snoop_cbo_t;
  logic [SlotW-1:0]   rd_pick_t;
  logic [SlotW-1:0]   wr_pick_t;
  logic               rd_take_t;
  logic               wr_take_t;
  snoop_stage_t       stage_t;
  snoop_stage_t       stage_q[StageNum];
  snoop_stage_t       stage_c;
  logic               commit_ok_c;
  logic               rd_go_c;
  logic               rd_drop_c;
  logic               wr_go_c;
  logic               wr_drop_c;

  // Slot state
  logic [Slots-1:0]     rd_free_q;
  logic [Slots-1:0]     wr_free_q;
  logic [TxnIdW-1:0]    rd_tid_q[Slots];
  logic [LineAddrW-1:0] rd_line_q[Slots];
  logic [Slots-1:0]     rd_beat_q;
  logic [Slots-1:0]     rd_err_q;
  logic [Slots-1:0]     rd_decerr_q;
  logic [LineAddrW-1:0] wr_line_q[Slots];
  logic [AgentW-1:0]    wr_dst_q[Slots];
  logic [SrcTagW-1:0]   wr_src_tag_q[Slots];
  logic [TxnIds-1:0]    wb_map_valid_q;
  logic [SlotW-1:0]     wb_map_slot_q[TxnIds];

  // Read path
  logic                 ar_push;
  logic                 ar_queue_ready;
  logic [AddrQW-1:0]    ar_head;
  logic                 r_valid_q;
  r_stage_t             r_q;
  logic                 r_take;
  logic                 r_beat;
  logic                 r_line_err;
  logic                 r_line_decerr;
  logic                 r_logs;
  logic                 rd_done;
  logic                 send_queue_push;
  logic                 send_queue_ready;
  logic                 send_queue_valid;
  logic [SlotW-1:0]     send_queue_slot;
  logic                 send_start;
  logic                 send_second_q;
  logic [SlotW-1:0]     send_slot_q;
  logic [SlotW-1:0]     send_slot;
  logic [OutCountW-1:0] send_used_q;
  logic                 send_pop;
  send_meta_t           send_meta_q;
  logic [BufRowW-1:0]   rbuf_rd_data;
  logic                 out_push;
  logic                 out_ready;
  logic                 out_valid;
  logic [BufRowW+TxnIdW+1:0] out_data;

  // Write path
  logic                 bin_valid_q;
  bus_beat_t            bin_q;
  logic                 bin_hit;
  logic [SlotW-1:0]     bin_slot;
  logic                 wr_done;
  logic                 wq_push;
  logic                 aw_queue_ready;
  logic                 aw_queue_valid;
  logic [AddrQW-1:0]    aw_head;
  logic                 wq_ready;
  logic                 wq_valid;
  logic [SlotW-1:0]     wq_slot;
  logic                 w_start;
  logic                 w_second_q;
  logic [SlotW-1:0]     w_slot_q;
  logic [SlotW-1:0]     w_slot;
  logic [OutCountW-1:0] w_used_q;
  logic                 w_pop;
  w_meta_t              w_meta_q;
  logic [BufRowW-1:0]   wbuf_rd_data;
  logic                 w_beat_push;
  logic                 w_fifo_ready;
  w_beat_t              w_head;
  logic                 b_take;
  logic                 b_err;

  // Completions and error log
  bus_cmpl_t            cmpl_q;
  err_event_t           rd_log_q;
  err_event_t           wr_log_q;
  err_event_t           err_out_q;
  logic                 err_turn_q;
  logic                 pick_rd_log;
  logic                 pick_wr_log;

  // Leave the request channel idle, because this build issues no bus requests
  assign mem_bus_req_o = '0;

  // Accept AXI responses only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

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
  assign rd_take_t = snoop_rd_t && (rd_free_q != '0);
  assign wr_take_t = snoop_wr_t && (wr_free_q != '0);

  always_comb begin
    stage_t       = '0;
    stage_t.valid = bus_mem_snoop_i.valid;
    stage_t.tid   = bus_mem_snoop_i.tid;
    stage_t.kill  = (snoop_rd_t && !rd_take_t) || (snoop_wr_t && !wr_take_t);
    stage_t.rd    = rd_take_t;
    stage_t.wr    = wr_take_t;
    stage_t.cbo   = snoop_cbo_t;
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
    mem_bus_sresp_o        = '0;
    mem_bus_sresp_o.valid  = stage_q[2].valid;
    mem_bus_sresp_o.tid    = stage_q[2].tid;
    mem_bus_sresp_o.kill   = stage_q[2].kill;
  end

  // Decide at the commit
  assign stage_c     = stage_q[StageNum-1];
  assign commit_ok_c = bus_mem_commit_i.valid && !bus_mem_commit_i.killed;
  assign rd_go_c     = stage_c.rd && commit_ok_c && !bus_mem_commit_i.owner;
  assign rd_drop_c   = stage_c.rd && !rd_go_c;
  assign wr_go_c     = stage_c.wr && commit_ok_c && (!stage_c.cbo || bus_mem_commit_i.owner);
  assign wr_drop_c   = stage_c.wr && !wr_go_c;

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
        rd_free_q[send_slot_q] <= 1'b1;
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
        wr_free_q[axi_bid_i] <= 1'b1;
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

  // Queue committed reads for the address channel
  assign ar_push = rd_go_c;

  tsd_fifo #(
    .Depth(Slots),
    .Width(AddrQW)
  ) u_ar_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ar_push),
    .in_ready_o (ar_queue_ready),
    .in_data_i  ({stage_c.slot, rd_line_q[stage_c.slot]}),
    .out_valid_o(axi_arvalid_o),
    .out_ready_i(axi_arready_i),
    .out_data_o (ar_head)
  );

  assign axi_arid_o    = ar_head[AddrQW-1-:SlotW];
  assign axi_araddr_o  = {ar_head[LineAddrW-1:0], {OffsetW{1'b0}}};
  assign axi_arlen_o   = AxiLenLine;
  assign axi_arsize_o  = AxiSizeBeat;
  assign axi_arburst_o = AxiBurstIncr;
  assign axi_arlock_o  = 1'b0;
  assign axi_arcache_o = AxiCacheNormal;
  assign axi_arprot_o  = AxiProtData;
  assign axi_arqos_o   = '0;

  // Hold off read data while a read error waits for the log
  assign r_logs       = r_valid_q && r_beat && r_line_err;
  assign axi_rready_o = running_q && !rd_log_q.valid && !r_logs;
  assign r_take       = axi_rvalid_i && axi_rready_o;

  // Register the read beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_take) begin
      r_q.id     <= axi_rid_i;
      r_q.err    <= axi_rresp_i[1];
      r_q.decerr <= (axi_rresp_i == AxiRespDecerr);
      r_q.poison <= axi_ruser_i;
      r_q.data   <= axi_rdata_i;
    end
  end

  // Count the beats and gather errors per slot
  assign r_beat        = rd_beat_q[r_q.id];
  assign r_line_err    = r_q.err || rd_err_q[r_q.id];
  assign r_line_decerr = r_q.decerr || rd_decerr_q[r_q.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_beat_q   <= '0;
      rd_err_q    <= '0;
      rd_decerr_q <= '0;
    end else if (rd_take_t || r_valid_q) begin
      if (rd_take_t) begin
        rd_beat_q[rd_pick_t]   <= 1'b0;
        rd_err_q[rd_pick_t]    <= 1'b0;
        rd_decerr_q[rd_pick_t] <= 1'b0;
      end
      if (r_valid_q) begin
        rd_beat_q[r_q.id]   <= !r_beat;
        rd_err_q[r_q.id]    <= r_line_err;
        rd_decerr_q[r_q.id] <= r_line_decerr;
      end
    end
  end

  // Queue a line for the bus once both beats are in
  assign send_queue_push = r_valid_q && r_beat;

  tsd_fifo #(
    .Depth(Slots),
    .Width(SlotW)
  ) u_send_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (send_queue_push),
    .in_ready_o (send_queue_ready),
    .in_data_i  (r_q.id),
    .out_valid_o(send_queue_valid),
    .out_ready_i(send_start),
    .out_data_o (send_queue_slot)
  );

  // Read a line out as two back-to-back rows, reserving both output entries first
  assign send_start = send_queue_valid && !send_second_q &&
                      (send_used_q <= OutCountW'(OutDepth - BeatsPerLine));
  assign send_slot  = send_second_q ? send_slot_q : send_queue_slot;
  assign rd_done    = send_second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_second_q <= 1'b0;
    end else begin
      send_second_q <= send_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_start) begin
      send_slot_q <= send_queue_slot;
    end
  end

  // Count output entries reserved and not yet taken by the bus
  assign send_pop = mem_bus_beat_o.valid && bus_mem_beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_used_q <= '0;
    end else if (send_start || send_second_q || send_pop) begin
      send_used_q <= send_used_q + OutCountW'(send_start) + OutCountW'(send_second_q) -
                     OutCountW'(send_pop);
    end
  end

  // Read the buffer row
  tsd_ram_1r1w #(
    .Depth(BufDepth),
    .Width(BufRowW)
  ) u_read_buffer (
    .clk_i    (clk_i),
    .rd_en_i  (send_start || send_second_q),
    .rd_addr_i({send_slot, send_second_q}),
    .rd_data_o(rbuf_rd_data),
    .wr_en_i  (r_valid_q),
    .wr_addr_i({r_q.id, r_beat}),
    .wr_data_i({r_q.poison, r_q.data})
  );

  // Carry the beat header beside the buffer read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_meta_q <= '0;
    end else begin
      send_meta_q.valid <= send_start || send_second_q;
      send_meta_q.tid   <= rd_tid_q[send_slot];
      send_meta_q.beat  <= send_second_q;
      send_meta_q.err   <= rd_err_q[send_slot];
    end
  end

  // Hold beats for the response channel
  assign out_push = send_meta_q.valid;

  tsd_fifo #(
    .Depth(OutDepth),
    .Width(BufRowW + TxnIdW + 2)
  ) u_send_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_push),
    .in_ready_o (out_ready),
    .in_data_i  ({send_meta_q.tid, send_meta_q.beat, send_meta_q.err, rbuf_rd_data}),
    .out_valid_o(out_valid),
    .out_ready_i(bus_mem_beat_ready_i),
    .out_data_o (out_data)
  );

  always_comb begin
    mem_bus_beat_o        = '0;
    mem_bus_beat_o.valid  = out_valid;
    {mem_bus_beat_o.tid, mem_bus_beat_o.beat, mem_bus_beat_o.err, mem_bus_beat_o.poison,
     mem_bus_beat_o.data} = out_data;
  end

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

  // Queue the line for the address and data channels once both beats are in
  assign wq_push = bin_hit && bin_q.beat;

  tsd_fifo #(
    .Depth(Slots),
    .Width(AddrQW)
  ) u_aw_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wq_push),
    .in_ready_o (aw_queue_ready),
    .in_data_i  ({bin_slot, wr_line_q[bin_slot]}),
    .out_valid_o(aw_queue_valid),
    .out_ready_i(axi_awready_i),
    .out_data_o (aw_head)
  );

  assign axi_awvalid_o = aw_queue_valid;
  assign axi_awid_o    = aw_head[AddrQW-1-:SlotW];
  assign axi_awaddr_o  = {aw_head[LineAddrW-1:0], {OffsetW{1'b0}}};
  assign axi_awlen_o   = AxiLenLine;
  assign axi_awsize_o  = AxiSizeBeat;
  assign axi_awburst_o = AxiBurstIncr;
  assign axi_awlock_o  = 1'b0;
  assign axi_awcache_o = AxiCacheNormal;
  assign axi_awprot_o  = AxiProtData;
  assign axi_awqos_o   = '0;

  tsd_fifo #(
    .Depth(Slots),
    .Width(SlotW)
  ) u_w_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (wq_push),
    .in_ready_o (wq_ready),
    .in_data_i  (bin_slot),
    .out_valid_o(wq_valid),
    .out_ready_i(w_start),
    .out_data_o (wq_slot)
  );

  // Read the line out for the data channel, in address order
  assign w_start = wq_valid && !w_second_q && (w_used_q <= OutCountW'(OutDepth - BeatsPerLine));
  assign w_slot  = w_second_q ? w_slot_q : wq_slot;
  assign w_pop   = axi_wvalid_o && axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_second_q <= 1'b0;
    end else begin
      w_second_q <= w_start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_start) begin
      w_slot_q <= wq_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_used_q <= '0;
    end else if (w_start || w_second_q || w_pop) begin
      w_used_q <= w_used_q + OutCountW'(w_start) + OutCountW'(w_second_q) - OutCountW'(w_pop);
    end
  end

  tsd_ram_1r1w #(
    .Depth(BufDepth),
    .Width(BufRowW)
  ) u_write_buffer (
    .clk_i    (clk_i),
    .rd_en_i  (w_start || w_second_q),
    .rd_addr_i({w_slot, w_second_q}),
    .rd_data_o(wbuf_rd_data),
    .wr_en_i  (bin_hit),
    .wr_addr_i({bin_slot, bin_q.beat}),
    .wr_data_i({bin_q.poison, bin_q.data})
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_meta_q <= '0;
    end else begin
      w_meta_q.valid <= w_start || w_second_q;
      w_meta_q.last  <= w_second_q;
    end
  end

  // Hold beats for the data channel
  assign w_beat_push = w_meta_q.valid;

  tsd_fifo #(
    .Depth(OutDepth),
    .Width(BufRowW + 1)
  ) u_w_beats (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (w_beat_push),
    .in_ready_o (w_fifo_ready),
    .in_data_i  ({w_meta_q.last, wbuf_rd_data}),
    .out_valid_o(axi_wvalid_o),
    .out_ready_i(axi_wready_i),
    .out_data_o (w_head)
  );

  assign axi_wdata_o = w_head.data;
  assign axi_wuser_o = w_head.poison;
  assign axi_wlast_o = w_head.last;
  assign axi_wstrb_o = '1;

  // Take a write response, one cycle after a write error is logged
  assign axi_bready_o = running_q && !wr_log_q.valid;
  assign b_take       = axi_bvalid_i && axi_bready_o;
  assign b_err        = axi_bresp_i[1];
  assign wr_done      = b_take;

  // Acknowledge the written line to its requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_q <= '0;
    end else begin
      cmpl_q.valid <= b_take;
      if (b_take) begin
        cmpl_q.dst     <= wr_dst_q[axi_bid_i];
        cmpl_q.src_tag <= wr_src_tag_q[axi_bid_i];
        cmpl_q.err     <= b_err;
      end
    end
  end

  assign mem_bus_cmpl_o = cmpl_q;

  // ---------------------------------------------------------------------------------------------
  // Error log

  // Log a read error once per line, at its last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_log_q <= '0;
    end else if (r_logs || pick_rd_log) begin
      rd_log_q.valid <= r_logs;
      if (r_logs) begin
        rd_log_q.kind <= r_line_decerr ? ERR_AXI_RD_DECERR : ERR_AXI_RD_SLVERR;
        rd_log_q.src  <= AgentW'(MemAgent);
        rd_log_q.addr <= {rd_line_q[r_q.id], {OffsetW{1'b0}}};
      end
    end
  end

  // Log a write error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_log_q <= '0;
    end else if ((b_take && b_err) || pick_wr_log) begin
      wr_log_q.valid <= b_take && b_err;
      if (b_take && b_err) begin
        wr_log_q.kind <= (axi_bresp_i == AxiRespDecerr) ? ERR_AXI_WR_DECERR : ERR_AXI_WR_SLVERR;
        wr_log_q.src  <= AgentW'(MemAgent);
        wr_log_q.addr <= {wr_line_q[axi_bid_i], {OffsetW{1'b0}}};
      end
    end
  end

  // Send one event a cycle, alternating when both wait
  assign pick_rd_log = rd_log_q.valid && (!wr_log_q.valid || err_turn_q);
  assign pick_wr_log = wr_log_q.valid && !pick_rd_log;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_turn_q <= 1'b0;
    end else if (rd_log_q.valid && wr_log_q.valid) begin
      err_turn_q <= !err_turn_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_out_q <= '0;
    end else begin
      err_out_q <= pick_rd_log ? rd_log_q : (pick_wr_log ? wr_log_q : '0);
    end
  end

  assign mem_regs_err_o = err_out_q;

  // Tie off what only the bound checker reads. The grant never comes because no request is
  // made, write data from the bus carries no error, the beat count decides RLAST, and the
  // queues are sized for every slot so they are never full.
  logic unused_inputs;
  assign unused_inputs = ^{bus_mem_grant_i, bin_q.valid, bin_q.err, axi_rlast_i, bus_mem_commit_i.src,
                           bus_mem_commit_i.src_tag, bus_mem_commit_i.cmd, bus_mem_commit_i.line,
                           bus_mem_commit_i.shared, stage_c.valid, stage_c.tid, stage_c.kill, ar_queue_ready, send_queue_ready, out_ready, aw_queue_ready, wq_ready,
                           w_fifo_ready};

endmodule
