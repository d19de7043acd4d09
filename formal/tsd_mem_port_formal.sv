// Memory port formal harness

module tsd_mem_port_formal
  import tsd_pkg::*;
#(
  parameter int unsigned Sources  = 2,
  parameter int unsigned LineBits = 3,
  parameter int unsigned DataBits = 8,
  parameter int unsigned TidBits  = 3,
  parameter bit          EndToEnd = 1'b1,
  parameter bit          Progress = 1'b0,
  parameter bit          Reserve  = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  // Bus side stimulus
  input bus_snoop_t  bus_mem_snoop_i,
  input bus_commit_t bus_mem_commit_i,
  input logic        bus_mem_beat_ready_i,
  input bus_beat_t   other_beat_i,

  // AXI slave stimulus
  input logic                axi_awready_i,
  input logic                axi_wready_i,
  input logic [  AxiIdW-1:0] axi_bid_i,
  input logic [         1:0] axi_bresp_i,
  input logic                axi_bvalid_i,
  input logic                axi_arready_i,
  input logic [  AxiIdW-1:0] axi_rid_i,
  input logic [AxiDataW-1:0] axi_rdata_i,
  input logic [         1:0] axi_rresp_i,
  input logic                axi_rlast_i,
  input logic [AxiUserW-1:0] axi_ruser_i,
  input logic                axi_rvalid_i
);

  localparam int unsigned History = SnoopWindow - 1;
  localparam int unsigned AxiIds = 1 << AxiIdW;
  localparam int unsigned SeqW = AxiIdW + 2;
  localparam int unsigned SrcW = $clog2(Sources);
  localparam int unsigned Writers = Sources << SrcTagW;
  localparam int unsigned OutCountW = 3;
  localparam int unsigned FreeW = $clog2(AxiIds + 1);
  localparam int unsigned HoldsW = $clog2(MaxCores + 1);

  // Port outputs
  bus_req_t                  mem_bus_req;
  bus_sresp_t                mem_bus_sresp;
  bus_beat_t                 mem_bus_beat;
  bus_cmpl_t                 mem_bus_cmpl;
  logic       [  AxiIdW-1:0] axi_awid;
  logic       [AxiAddrW-1:0] axi_awaddr;
  logic       [         7:0] axi_awlen;
  logic       [         2:0] axi_awsize;
  logic       [         1:0] axi_awburst;
  logic                      axi_awlock;
  logic       [         3:0] axi_awcache;
  logic       [         2:0] axi_awprot;
  logic       [         3:0] axi_awqos;
  logic                      axi_awvalid;
  logic       [AxiDataW-1:0] axi_wdata;
  logic       [AxiStrbW-1:0] axi_wstrb;
  logic                      axi_wlast;
  logic       [AxiUserW-1:0] axi_wuser;
  logic                      axi_wvalid;
  logic                      axi_bready;
  logic       [  AxiIdW-1:0] axi_arid;
  logic       [AxiAddrW-1:0] axi_araddr;
  logic       [         7:0] axi_arlen;
  logic       [         2:0] axi_arsize;
  logic       [         1:0] axi_arburst;
  logic                      axi_arlock;
  logic       [         3:0] axi_arcache;
  logic       [         2:0] axi_arprot;
  logic       [         3:0] axi_arqos;
  logic                      axi_arvalid;
  logic                      axi_rready;
  err_event_t                mem_regs_err;
  axi_req_t                  dut_axi_req;
  axi_rsp_t                  dut_axi_rsp;

  // Stimulus with narrow lines and data
  bus_snoop_t                snoop;
  bus_beat_t                 other_beat;
  logic       [AxiDataW-1:0] axi_rdata;

  // Beat broadcast seen by the port
  bus_beat_t                 bus_mem_beat;

  // Reset sequence
  logic                      first_q = 1'b1;
  logic                      check;
  logic                      check_deep;

  // Broadcasts of the last four cycles and the port's answers
  bus_snoop_t [ History-1:0] history_q;
  logic                      sresp_kill_q;

  // Transaction classes
  logic                      snoop_read;
  logic                      snoop_write;
  logic                      snoop_cbo;
  logic                      commit_ok;
  logic                      commit_read;
  logic                      commit_other;
  logic                      commit_write;
  logic                      commit_ends;
  logic       [    SrcW-1:0] snoop_src;
  logic       [    SrcW-1:0] commit_src;
  logic       [    SrcW-1:0] cmpl_src;

  // Transaction IDs and writers in use
  logic       [  TxnIds-1:0] id_busy_q;
  logic       [  TxnIds-1:0] id_read_q;
  logic       [  TxnIds-1:0] id_sent_q;
  logic       [  TxnIds-1:0] id_other_q;
  logic       [  TxnIds-1:0] id_started_q;
  logic       [  TxnIds-1:0] id_busy_d;
  logic       [  TxnIds-1:0] id_read_d;
  logic       [  TxnIds-1:0] id_sent_d;
  logic       [  TxnIds-1:0] id_other_d;
  logic       [  TxnIds-1:0] id_started_d;
  logic       [ Writers-1:0] writer_busy_q;
  logic       [ Writers-1:0] writer_ordered_q;
  logic       [ Writers-1:0] writer_busy_d;
  logic       [ Writers-1:0] writer_ordered_d;

  // Beats on the response channel
  logic                      beat_taken;
  logic                      beat_taken_q;
  bus_beat_t                 mem_beat_q;
  logic                      mem_ready_q;
  logic                      other_first_q;
  bus_beat_t                 other_beat_q;

  // AXI handshakes and IDs in flight
  logic                      ar_take;
  logic                      aw_take;
  logic                      w_take;
  logic                      r_take;
  logic                      b_take;
  logic       [  AxiIds-1:0] rd_busy_q;
  logic       [  AxiIds-1:0] r_second_q;
  logic       [  AxiIds-1:0] wr_busy_q;
  logic       [    SeqW-1:0] aw_count_q;
  logic       [    SeqW-1:0] w_count_q;
  logic       [    SeqW-1:0] aw_seq_q         [AxiIds];
  logic       [    SeqW-1:0] w_done_gap;
  logic                      ar_hold_q;
  logic                      aw_hold_q;
  logic                      w_hold_q;
  logic                      r_hold_q;
  logic                      b_hold_q;
  logic       [  AxiIdW-1:0] ar_id_q;
  logic       [AxiAddrW-1:0] ar_addr_q;
  logic       [  AxiIdW-1:0] aw_id_q;
  logic       [AxiAddrW-1:0] aw_addr_q;
  logic       [AxiDataW-1:0] w_data_q;
  logic       [AxiUserW-1:0] w_user_q;
  logic                      w_last_q;
  logic       [  AxiIdW-1:0] r_id_q;
  logic       [AxiDataW-1:0] r_data_q;
  logic       [         1:0] r_resp_q;
  logic                      r_last_q;
  logic       [AxiUserW-1:0] r_user_q;
  logic       [  AxiIdW-1:0] b_id_q;
  logic       [         1:0] b_resp_q;

  // Narrow lines and data so that unused bits fold away
  always_comb begin
    snoop           = bus_mem_snoop_i;
    snoop.line      = LineAddrW'(bus_mem_snoop_i.line[LineBits-1:0]);
    snoop.tid       = TxnIdW'(bus_mem_snoop_i.tid[TidBits-1:0]);
    other_beat      = other_beat_i;
    other_beat.data = BeatW'(other_beat_i.data[DataBits-1:0]);
    axi_rdata       = AxiDataW'(axi_rdata_i[DataBits-1:0]);
  end

  tsd_mem_port #(
      .RsvAgents(Sources)
  ) u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .mem_bus_req_o       (mem_bus_req),
      .bus_mem_grant_i     (1'b0),
      .bus_mem_snoop_i     (snoop),
      .mem_bus_sresp_o     (mem_bus_sresp),
      .bus_mem_commit_i    (bus_mem_commit_i),
      .mem_bus_beat_o      (mem_bus_beat),
      .bus_mem_beat_ready_i(bus_mem_beat_ready_i),
      .bus_mem_beat_i      (bus_mem_beat),
      .mem_bus_cmpl_o      (mem_bus_cmpl),
      .mem_axi_req_o       (dut_axi_req),
      .axi_mem_rsp_i       (dut_axi_rsp),
      .mem_regs_err_o      (mem_regs_err)
  );

  // Flatten the AXI4 request for the checks
  assign axi_awid    = dut_axi_req.aw.id;
  assign axi_awaddr  = dut_axi_req.aw.addr;
  assign axi_awlen   = dut_axi_req.aw.len;
  assign axi_awsize  = dut_axi_req.aw.size;
  assign axi_awburst = dut_axi_req.aw.burst;
  assign axi_awlock  = dut_axi_req.aw.lock;
  assign axi_awcache = dut_axi_req.aw.cache;
  assign axi_awprot  = dut_axi_req.aw.prot;
  assign axi_awqos   = dut_axi_req.aw.qos;
  assign axi_awvalid = dut_axi_req.aw_valid;
  assign axi_wdata   = dut_axi_req.w.data;
  assign axi_wstrb   = dut_axi_req.w.strb;
  assign axi_wlast   = dut_axi_req.w.last;
  assign axi_wuser   = dut_axi_req.w.user;
  assign axi_wvalid  = dut_axi_req.w_valid;
  assign axi_bready  = dut_axi_req.b_ready;
  assign axi_arid    = dut_axi_req.ar.id;
  assign axi_araddr  = dut_axi_req.ar.addr;
  assign axi_arlen   = dut_axi_req.ar.len;
  assign axi_arsize  = dut_axi_req.ar.size;
  assign axi_arburst = dut_axi_req.ar.burst;
  assign axi_arlock  = dut_axi_req.ar.lock;
  assign axi_arcache = dut_axi_req.ar.cache;
  assign axi_arprot  = dut_axi_req.ar.prot;
  assign axi_arqos   = dut_axi_req.ar.qos;
  assign axi_arvalid = dut_axi_req.ar_valid;
  assign axi_rready  = dut_axi_req.r_ready;

  // Gather the AXI4 response
  always_comb begin
    dut_axi_rsp.aw_ready = axi_awready_i;
    dut_axi_rsp.w_ready  = axi_wready_i;
    dut_axi_rsp.b.id     = axi_bid_i;
    dut_axi_rsp.b.resp   = axi_bresp_i;
    dut_axi_rsp.b_valid  = axi_bvalid_i;
    dut_axi_rsp.ar_ready = axi_arready_i;
    dut_axi_rsp.r.id     = axi_rid_i;
    dut_axi_rsp.r.data   = axi_rdata;
    dut_axi_rsp.r.resp   = axi_rresp_i;
    dut_axi_rsp.r.last   = axi_rlast_i;
    dut_axi_rsp.r.user   = axi_ruser_i;
    dut_axi_rsp.r_valid  = axi_rvalid_i;
  end

  // Start from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  assign check = rst_ni;
  assign check_deep = rst_ni && EndToEnd;

  // ---------------------------------------------------------------------------------------------
  // Transactions

  // Classify the broadcast and the commit
  assign snoop_read = (snoop.cmd == CMD_READ_SHARED) || (snoop.cmd == CMD_READ_UNIQUE);
  assign snoop_cbo   = (snoop.cmd == CMD_CLEAN_SHARED) ||
                       (snoop.cmd == CMD_CLEAN_INVALID) ||
                       (snoop.cmd == CMD_BACK_INVALIDATE);
  assign snoop_write = (snoop.cmd == CMD_WRITE_BACK) || snoop_cbo;
  assign snoop_src = snoop.src[SrcW-1:0];

  assign commit_ok = bus_mem_commit_i.valid && !bus_mem_commit_i.killed;
  assign commit_read  = commit_ok && !bus_mem_commit_i.owner &&
                        ((bus_mem_commit_i.cmd == CMD_READ_SHARED) ||
                         (bus_mem_commit_i.cmd == CMD_READ_UNIQUE));
  assign commit_write = commit_ok &&
                        ((bus_mem_commit_i.cmd == CMD_WRITE_BACK) ||
                         (bus_mem_commit_i.owner &&
                          ((bus_mem_commit_i.cmd == CMD_CLEAN_SHARED) ||
                           (bus_mem_commit_i.cmd == CMD_CLEAN_INVALID) ||
                           (bus_mem_commit_i.cmd == CMD_BACK_INVALIDATE))));
  assign commit_other = commit_write || (commit_ok && bus_mem_commit_i.owner &&
                        ((bus_mem_commit_i.cmd == CMD_READ_SHARED) ||
                         (bus_mem_commit_i.cmd == CMD_READ_UNIQUE)));
  assign commit_ends = bus_mem_commit_i.valid && !commit_read && !commit_other;
  assign commit_src = bus_mem_commit_i.src[SrcW-1:0];
  assign cmpl_src = mem_bus_cmpl.dst[SrcW-1:0];

  // Track the window and the port's kill answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q    <= '0;
      sresp_kill_q <= 1'b0;
    end else begin
      history_q    <= {history_q[History-2:0], snoop};
      sresp_kill_q <= mem_bus_sresp.valid && mem_bus_sresp.kill;
    end
  end

  // Follow every ID and writer from broadcast to release
  assign beat_taken = mem_bus_beat.valid && bus_mem_beat_ready_i;

  always_comb begin
    id_busy_d        = id_busy_q;
    id_read_d        = id_read_q;
    id_sent_d        = id_sent_q;
    id_other_d       = id_other_q;
    id_started_d     = id_started_q;
    writer_busy_d    = writer_busy_q;
    writer_ordered_d = writer_ordered_q;
    if (snoop.valid) begin
      id_busy_d[snoop.tid] = 1'b1;
      if (snoop_write) begin
        writer_busy_d[{snoop_src, snoop.src_tag}] = 1'b1;
      end
    end
    if (commit_read) begin
      id_read_d[bus_mem_commit_i.tid] = 1'b1;
    end
    if (commit_other) begin
      id_other_d[bus_mem_commit_i.tid] = 1'b1;
    end
    if (commit_ends) begin
      id_busy_d[bus_mem_commit_i.tid] = 1'b0;
    end
    if (bus_mem_commit_i.valid && history_q[3].valid &&
        ((history_q[3].cmd == CMD_WRITE_BACK) || (history_q[3].cmd == CMD_CLEAN_SHARED) ||
         (history_q[3].cmd == CMD_CLEAN_INVALID) || (history_q[3].cmd == CMD_BACK_INVALIDATE))) begin
      if (commit_write) begin
        writer_ordered_d[{commit_src, bus_mem_commit_i.src_tag}] = 1'b1;
      end else begin
        writer_busy_d[{commit_src, bus_mem_commit_i.src_tag}] = 1'b0;
      end
    end
    if (beat_taken) begin
      id_sent_d[mem_bus_beat.tid] = !mem_bus_beat.beat;
      if (mem_bus_beat.beat) begin
        id_read_d[mem_bus_beat.tid] = 1'b0;
        id_busy_d[mem_bus_beat.tid] = 1'b0;
      end
    end
    if (other_beat.valid && !beat_taken_q) begin
      id_started_d[other_beat.tid] = !other_beat.beat;
      if (other_beat.beat) begin
        id_other_d[other_beat.tid] = 1'b0;
        id_busy_d[other_beat.tid]  = 1'b0;
      end
    end
    if (mem_bus_cmpl.valid) begin
      writer_busy_d[{cmpl_src, mem_bus_cmpl.src_tag}]    = 1'b0;
      writer_ordered_d[{cmpl_src, mem_bus_cmpl.src_tag}] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q        <= '0;
      id_read_q        <= '0;
      id_sent_q        <= '0;
      id_other_q       <= '0;
      id_started_q     <= '0;
      writer_busy_q    <= '0;
      writer_ordered_q <= '0;
    end else begin
      id_busy_q        <= id_busy_d;
      id_read_q        <= id_read_d;
      id_sent_q        <= id_sent_d;
      id_other_q       <= id_other_d;
      id_started_q     <= id_started_d;
      writer_busy_q    <= writer_busy_d;
      writer_ordered_q <= writer_ordered_d;
    end
  end

  // Remember the port's beat and the other sources' beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_taken_q  <= 1'b0;
      mem_beat_q    <= '0;
      mem_ready_q   <= 1'b0;
      other_first_q <= 1'b0;
      other_beat_q  <= '0;
    end else begin
      beat_taken_q  <= beat_taken;
      mem_beat_q    <= mem_bus_beat;
      mem_ready_q   <= bus_mem_beat_ready_i;
      other_first_q <= other_beat.valid && !beat_taken_q && !other_beat.beat;
      other_beat_q  <= other_beat;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus behaviour

  // Broadcast a free ID with a defined command from one of the modelled L1s
  always_comb begin
    if (snoop.valid) begin
      assume (!id_busy_q[snoop.tid]);
      assume (snoop.cmd <= CMD_BACK_INVALIDATE);
      assume (snoop.src < AgentW'(Sources));
      if (snoop_write) begin
        assume (!writer_busy_q[{snoop_src, snoop.src_tag}]);
      end
    end
    if (!rst_ni) begin
      assume (!snoop.valid);
    end
  end

  // Commit every broadcast four cycles later, killed if the port killed it
  always_comb begin
    assume (bus_mem_commit_i.valid == history_q[3].valid);
    if (bus_mem_commit_i.valid) begin
      assume (bus_mem_commit_i.tid == history_q[3].tid);
      assume (bus_mem_commit_i.src == history_q[3].src);
      assume (bus_mem_commit_i.src_tag == history_q[3].src_tag);
      assume (bus_mem_commit_i.cmd == history_q[3].cmd);
      assume (bus_mem_commit_i.line == history_q[3].line);
      assume (!sresp_kill_q || bus_mem_commit_i.killed);
    end
  end

  // Take beat 1 right after beat 0, and nothing from the port while another source sends
  always_comb begin
    if (rst_ni && !first_q && beat_taken_q && !mem_beat_q.beat) begin
      assume (bus_mem_beat_ready_i);
    end
    if (other_beat.valid && !beat_taken_q && !other_beat.beat) begin
      assume (!bus_mem_beat_ready_i);
    end
    if (!rst_ni) begin
      assume (!bus_mem_beat_ready_i);
    end
  end

  // Broadcast the port's taken beat, or another source's line, beat 0 then beat 1
  always_comb begin
    bus_mem_beat = beat_taken_q ? mem_beat_q : other_beat;
    if (!beat_taken_q && other_beat.valid) begin
      if (other_beat.beat) begin
        assume (other_first_q && other_beat.tid == other_beat_q.tid);
      end else begin
        assume (id_other_q[other_beat.tid] && !id_started_q[other_beat.tid]);
      end
    end
    if (other_first_q) begin
      assume (!beat_taken_q && other_beat.valid && other_beat.beat);
    end
    if (!rst_ni || first_q) begin
      assume (!other_beat.valid);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI slave behaviour

  assign ar_take = axi_arvalid && axi_arready_i;
  assign aw_take = axi_awvalid && axi_awready_i;
  assign w_take  = axi_wvalid && axi_wready_i;
  assign r_take  = axi_rvalid_i && axi_rready;
  assign b_take  = axi_bvalid_i && axi_bready;

  // Track bursts in flight and the order of write data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q  <= '0;
      r_second_q <= '0;
      wr_busy_q  <= '0;
      aw_count_q <= '0;
      w_count_q  <= '0;
    end else begin
      if (ar_take) begin
        rd_busy_q[axi_arid] <= 1'b1;
      end
      if (r_take) begin
        r_second_q[axi_rid_i] <= !axi_rlast_i;
        if (axi_rlast_i) begin
          rd_busy_q[axi_rid_i] <= 1'b0;
        end
      end
      if (aw_take) begin
        wr_busy_q[axi_awid] <= 1'b1;
        aw_count_q          <= aw_count_q + 1'b1;
      end
      if (w_take && axi_wlast) begin
        w_count_q <= w_count_q + 1'b1;
      end
      if (b_take) begin
        wr_busy_q[axi_bid_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_seq_q[axi_awid] <= aw_count_q;
    end
  end

  // Remember each channel's offer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= 1'b0;
      aw_hold_q <= 1'b0;
      w_hold_q  <= 1'b0;
      r_hold_q  <= 1'b0;
      b_hold_q  <= 1'b0;
    end else begin
      ar_hold_q <= axi_arvalid && !axi_arready_i;
      aw_hold_q <= axi_awvalid && !axi_awready_i;
      w_hold_q  <= axi_wvalid && !axi_wready_i;
      r_hold_q  <= axi_rvalid_i && !axi_rready;
      b_hold_q  <= axi_bvalid_i && !axi_bready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_id_q   <= axi_arid;
    ar_addr_q <= axi_araddr;
    aw_id_q   <= axi_awid;
    aw_addr_q <= axi_awaddr;
    w_data_q  <= axi_wdata;
    w_user_q  <= axi_wuser;
    w_last_q  <= axi_wlast;
    r_id_q    <= axi_rid_i;
    r_data_q  <= axi_rdata;
    r_resp_q  <= axi_rresp_i;
    r_last_q  <= axi_rlast_i;
    r_user_q  <= axi_ruser_i;
    b_id_q    <= axi_bid_i;
    b_resp_q  <= axi_bresp_i;
  end

  // Return read data only for bursts in flight, two beats each, holding each beat until taken
  always_comb begin
    if (axi_rvalid_i) begin
      assume (rd_busy_q[axi_rid_i]);
      assume (axi_rlast_i == r_second_q[axi_rid_i]);
    end
    if (r_hold_q) begin
      assume (axi_rvalid_i);
      assume (axi_rid_i == r_id_q);
      assume (axi_rdata == r_data_q);
      assume (axi_rresp_i == r_resp_q);
      assume (axi_rlast_i == r_last_q);
      assume (axi_ruser_i == r_user_q);
    end
    if (!rst_ni) begin
      assume (!axi_rvalid_i && !axi_bvalid_i);
    end
  end

  // Respond to a write only after its address and its last data beat
  assign w_done_gap = w_count_q - aw_seq_q[axi_bid_i];

  always_comb begin
    if (axi_bvalid_i) begin
      assume (wr_busy_q[axi_bid_i]);
      assume (w_done_gap != '0 && w_done_gap <= SeqW'(AxiIds));
    end
    if (b_hold_q) begin
      assume (axi_bvalid_i);
      assume (axi_bid_i == b_id_q);
      assume (axi_bresp_i == b_resp_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI master checks

  // Hold every request and write beat until taken, with a stable payload
  always_comb begin
    if (check) begin
      if (ar_hold_q) begin
        assert (axi_arvalid);
        assert (axi_arid == ar_id_q);
        assert (axi_araddr == ar_addr_q);
      end
      if (aw_hold_q) begin
        assert (axi_awvalid);
        assert (axi_awid == aw_id_q);
        assert (axi_awaddr == aw_addr_q);
      end
      if (w_hold_q) begin
        assert (axi_wvalid);
        assert (axi_wdata == w_data_q);
        assert (axi_wuser == w_user_q);
        assert (axi_wlast == w_last_q);
      end
    end
  end

  // Use an AXI ID only once at a time
  always_comb begin
    if (check_deep) begin
      if (ar_take) begin
        assert (!rd_busy_q[axi_arid]);
      end
      if (aw_take) begin
        assert (!wr_busy_q[axi_awid]);
      end
    end
  end

  // Fix the burst shape
  always_comb begin
    if (check) begin
      if (axi_arvalid) begin
        assert (axi_arlen == 8'd1 && axi_arsize == 3'd5 && axi_arburst == 2'b01);
      end
      if (axi_awvalid) begin
        assert (axi_awlen == 8'd1 && axi_awsize == 3'd5 && axi_awburst == 2'b01);
        assert (axi_wstrb == '1 || !axi_wvalid);
      end
    end
  end

  // Keep the queue pointers, counts and ready flags consistent
  always_comb begin
    if (check) begin
      assert (u_dut.u_axi_read.u_ar_queue.count_q <= 6'd32);
      assert (u_dut.u_axi_read.u_ar_queue.wr_ptr_q == 5'(u_dut.u_axi_read.u_ar_queue.rd_ptr_q + u_dut.u_axi_read.u_ar_queue.count_q));
      assert (!u_dut.u_axi_read.u_ar_queue.in_ready_q || u_dut.u_axi_read.u_ar_queue.count_q != 6'd32);
      assert (u_dut.u_axi_write.u_aw_queue.count_q <= 6'd32);
      assert (u_dut.u_axi_write.u_aw_queue.wr_ptr_q == 5'(u_dut.u_axi_write.u_aw_queue.rd_ptr_q + u_dut.u_axi_write.u_aw_queue.count_q));
      assert (!u_dut.u_axi_write.u_aw_queue.in_ready_q || u_dut.u_axi_write.u_aw_queue.count_q != 6'd32);
      assert (u_dut.u_axi_write.u_w_beats.count_q <= 3'd4);
      assert (u_dut.u_axi_write.u_w_beats.wr_ptr_q == 2'(u_dut.u_axi_write.u_w_beats.rd_ptr_q + u_dut.u_axi_write.u_w_beats.count_q));
      assert (!u_dut.u_axi_write.u_w_beats.in_ready_q || u_dut.u_axi_write.u_w_beats.count_q != 3'd4);
      assert (u_dut.u_send.u_send_beats.count_q <= 3'd4);
      assert (u_dut.u_send.u_send_beats.wr_ptr_q ==
              2'(u_dut.u_send.u_send_beats.rd_ptr_q + u_dut.u_send.u_send_beats.count_q));
      assert (!u_dut.u_send.u_send_beats.in_ready_q || u_dut.u_send.u_send_beats.count_q != 3'd4);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Bus agent checks

  // Answer every broadcast at T+3 with its tid
  always_comb begin
    if (check) begin
      assert (mem_bus_sresp.valid == history_q[2].valid);
      if (mem_bus_sresp.valid) begin
        assert (mem_bus_sresp.tid == history_q[2].tid);
        assert (!mem_bus_sresp.shared && !mem_bus_sresp.owner);
      end
      assert (!mem_bus_req.valid);
    end
  end

  // Send two beats for every committed read it took, and nothing else
  always_comb begin
    if (check_deep && mem_bus_beat.valid) begin
      assert (id_read_q[mem_bus_beat.tid]);
      assert (mem_bus_beat.beat == id_sent_q[mem_bus_beat.tid]);
    end
  end

  // Hold a beat until taken, and present beat 1 right after beat 0
  always_comb begin
    if (check_deep && !first_q) begin
      if (mem_beat_q.valid && !mem_ready_q) begin
        assert (mem_bus_beat == mem_beat_q);
      end
      if (beat_taken_q && !mem_beat_q.beat) begin
        assert (mem_bus_beat.valid && mem_bus_beat.beat && mem_bus_beat.tid == mem_beat_q.tid);
      end
    end
  end

  // Acknowledge each ordered write once, to its requester
  always_comb begin
    if (check_deep && mem_bus_cmpl.valid) begin
      assert (mem_bus_cmpl.dst < AgentW'(Sources));
      assert (writer_ordered_q[{cmpl_src, mem_bus_cmpl.src_tag}]);
    end
  end

  // Keep the harness states consistent
  always_comb begin
    if (check_deep) begin
      assert ((id_read_q & ~id_busy_q) == '0);
      assert ((id_other_q & ~id_busy_q) == '0);
      assert ((id_read_q & id_other_q) == '0);
      assert ((id_sent_q & ~id_read_q) == '0);
      assert ((id_started_q & ~id_other_q) == '0);
      assert ((writer_ordered_q & ~writer_busy_q) == '0);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Progress

  logic [2:0] r_stall_q;
  logic [2:0] b_stall_q;

  // Count the cycles in a row that AXI read data or a write response is refused
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      r_stall_q <= (u_dut.u_axi_read.running_q && !axi_rready) ? r_stall_q + 3'd1 : '0;
      b_stall_q <= (u_dut.u_axi_write.running_q && !axi_bready) ? b_stall_q + 3'd1 : '0;
    end
  end

  // Refuse AXI responses for at most three cycles in a row, and keep the beat reservations equal
  // to the beats on their way, so a line in the send queue always starts once the bus takes beats
  always_comb begin
    if (check && Progress) begin
      assert (r_stall_q <= 3'd3);
      assert (b_stall_q <= 3'd3);
      assert (u_dut.u_send.send_used_q == OutCountW'(u_dut.u_send.u_send_beats.count_q) +
                                          OutCountW'(u_dut.u_send.send_meta_q.valid));
      assert (!u_dut.u_send.send_queue_valid || u_dut.u_send.send_second_q ||
              (u_dut.u_send.send_used_q > 3'd2) || u_dut.u_send.send_start);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Slot reservations

  logic                   rsv_prev_q;
  logic [FreeW-1:0]       rd_free_prev_q;
  logic [HoldsW-1:0]      rd_holds_prev_q;
  logic                   rd_own_prev_q;
  logic [FreeW-1:0]       wr_free_prev_q;
  logic [HoldsW-1:0]      wr_holds_prev_q;
  logic                   wr_own_prev_q;

  always_ff @(posedge clk_i) begin
    rsv_prev_q      <= rst_ni;
    rd_free_prev_q  <= u_dut.rd_free_count;
    rd_holds_prev_q <= u_dut.rd_rsv_holds;
    rd_own_prev_q   <= u_dut.rd_take_t && u_dut.rd_rsv_own_t;
    wr_free_prev_q  <= u_dut.wr_free_count;
    wr_holds_prev_q <= u_dut.wr_rsv_holds;
    wr_own_prev_q   <= u_dut.wr_take_t && u_dut.wr_rsv_own_t;
  end

  // Give the slots kept for held reservations only to their requesters, never kill a held
  // requester while a slot is free, and hold no more slots than there are reservations
  always_comb begin
    if (check && Reserve) begin
      assert (!rsv_prev_q || (rd_free_prev_q < FreeW'(rd_holds_prev_q)) || rd_own_prev_q ||
              (u_dut.rd_free_count >= FreeW'(rd_holds_prev_q)));
      assert (!rsv_prev_q || (wr_free_prev_q < FreeW'(wr_holds_prev_q)) || wr_own_prev_q ||
              (u_dut.wr_free_count >= FreeW'(wr_holds_prev_q)));
      assert (!(u_dut.rd_rsv_own_t && u_dut.rd_want_t) ||
              (u_dut.rd_free_count <= FreeW'(u_dut.rd_rsv_ahead)));
      assert (!(u_dut.wr_rsv_own_t && u_dut.wr_want_t) ||
              (u_dut.wr_free_count <= FreeW'(u_dut.wr_rsv_ahead)));
      assert (!u_dut.rd_rsv_own_t || (u_dut.rd_rsv_ahead < u_dut.rd_rsv_holds));
      assert (!u_dut.wr_rsv_own_t || (u_dut.wr_rsv_ahead < u_dut.wr_rsv_holds));
      for (int a = 0; a < Sources; a++) begin
        assert (!u_dut.u_rd_rsv.before_q[a][a]);
        assert (!u_dut.u_wr_rsv.before_q[a][a]);
      end
      assert (u_dut.rd_rsv_holds <= HoldsW'($countones(u_dut.u_rd_rsv.valid_q)));
      assert (u_dut.wr_rsv_holds <= HoldsW'($countones(u_dut.u_wr_rsv.valid_q)));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reachability

  // Reach a whole read, a whole write and its acknowledgment
  always_comb begin
    if (check) begin
      cover (ar_take);
      cover (beat_taken && mem_bus_beat.beat);
      cover (aw_take);
      cover (w_take && axi_wlast);
      cover (mem_bus_cmpl.valid);
    end
  end

endmodule
