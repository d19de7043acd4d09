// L2 AXI4 master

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

    // AXI4 master
    output logic [  AxiIdW-1:0] axi_awid_o,
    output logic [AxiAddrW-1:0] axi_awaddr_o,
    output logic [         7:0] axi_awlen_o,
    output logic [         2:0] axi_awsize_o,
    output logic [         1:0] axi_awburst_o,
    output logic                axi_awlock_o,
    output logic [         3:0] axi_awcache_o,
    output logic [         2:0] axi_awprot_o,
    output logic [         3:0] axi_awqos_o,
    output logic                axi_awvalid_o,
    input  logic                axi_awready_i,
    output logic [AxiDataW-1:0] axi_wdata_o,
    output logic [AxiStrbW-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,
    output logic [AxiUserW-1:0] axi_wuser_o,
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    input  logic [  AxiIdW-1:0] axi_bid_i,
    input  logic [         1:0] axi_bresp_i,
    input  logic                axi_bvalid_i,
    output logic                axi_bready_o,
    output logic [  AxiIdW-1:0] axi_arid_o,
    output logic [AxiAddrW-1:0] axi_araddr_o,
    output logic [         7:0] axi_arlen_o,
    output logic [         2:0] axi_arsize_o,
    output logic [         1:0] axi_arburst_o,
    output logic                axi_arlock_o,
    output logic [         3:0] axi_arcache_o,
    output logic [         2:0] axi_arprot_o,
    output logic [         3:0] axi_arqos_o,
    output logic                axi_arvalid_o,
    input  logic                axi_arready_i,
    input  logic [  AxiIdW-1:0] axi_rid_i,
    input  logic [AxiDataW-1:0] axi_rdata_i,
    input  logic [         1:0] axi_rresp_i,
    input  logic                axi_rlast_i,
    input  logic [AxiUserW-1:0] axi_ruser_i,
    input  logic                axi_rvalid_i,
    output logic                axi_rready_o
);

  // AXI burst attributes of a line
  localparam logic [7:0] AxiLenLine = 8'd1;
  localparam logic [2:0] AxiSizeBeat = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;

  logic                      running_q;
  logic        [L2Banks-1:0] rd_valid;
  logic        [L2Banks-1:0] rd_gnt;
  l2_rd_req_t                rd_sel;
  logic        [L2Banks-1:0] wr_valid;
  logic        [L2Banks-1:0] wr_gnt;
  l2_wr_beat_t               wr_sel;
  logic                      aw_sent_q;
  logic                      w_sent_q;
  logic                      aw_done;
  logic                      w_done;
  logic                      wr_take;
  l2_rd_beat_t               r_q;
  l2_wr_rsp_t                b_q;

  // Accept AXI responses only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read address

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
      .ready_i(axi_arready_i),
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

  assign axi_bank_rd_ready_o = rd_gnt & {L2Banks{axi_arready_i}};
  assign axi_arvalid_o       = rd_sel.valid;
  assign axi_arid_o          = rd_sel.id;
  assign axi_araddr_o        = {rd_sel.line, {OffsetW{1'b0}}};
  assign axi_arlen_o         = AxiLenLine;
  assign axi_arsize_o        = AxiSizeBeat;
  assign axi_arburst_o       = AxiBurstIncr;
  assign axi_arlock_o        = 1'b0;
  assign axi_arcache_o       = AxiCacheNormal;
  assign axi_arprot_o        = AxiProtData;
  assign axi_arqos_o         = '0;

  // ---------------------------------------------------------------------------------------------
  // Read data, registered and routed by the ID's bank bits

  assign axi_rready_o        = running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_q <= '0;
    end else begin
      r_q.valid <= axi_rvalid_i && axi_rready_o;
      if (axi_rvalid_i && axi_rready_o) begin
        r_q.id     <= axi_rid_i;
        r_q.beat   <= axi_rlast_i;
        r_q.resp   <= axi_rresp_i;
        r_q.poison <= axi_ruser_i;
        r_q.data   <= axi_rdata_i;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      axi_bank_rd_o[b]       = r_q;
      axi_bank_rd_o[b].valid = r_q.valid && (r_q.id[AxiIdW-1-:L2BankW] == L2BankW'(b));
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write address and data: beat 0 needs both handshakes, beat 1 only the data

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

  assign axi_awvalid_o = wr_sel.valid && !wr_sel.beat && !aw_sent_q;
  assign axi_wvalid_o  = wr_sel.valid && !w_sent_q;
  assign aw_done       = wr_sel.beat || aw_sent_q || axi_awready_i;
  assign w_done        = w_sent_q || axi_wready_i;
  assign wr_take       = wr_sel.valid && aw_done && w_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (wr_take) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      if (axi_awvalid_o && axi_awready_i) begin
        aw_sent_q <= 1'b1;
      end
      if (axi_wvalid_o && axi_wready_i) begin
        w_sent_q <= 1'b1;
      end
    end
  end

  assign axi_bank_wr_ready_o = wr_gnt & {L2Banks{wr_take}};
  assign axi_awid_o          = wr_sel.id;
  assign axi_awaddr_o        = {wr_sel.line, {OffsetW{1'b0}}};
  assign axi_awlen_o         = AxiLenLine;
  assign axi_awsize_o        = AxiSizeBeat;
  assign axi_awburst_o       = AxiBurstIncr;
  assign axi_awlock_o        = 1'b0;
  assign axi_awcache_o       = AxiCacheNormal;
  assign axi_awprot_o        = AxiProtData;
  assign axi_awqos_o         = '0;
  assign axi_wdata_o         = wr_sel.data;
  assign axi_wstrb_o         = '1;
  assign axi_wlast_o         = wr_sel.beat;
  assign axi_wuser_o         = wr_sel.poison;

  // ---------------------------------------------------------------------------------------------
  // Write responses, registered and routed by the ID's bank bits

  assign axi_bready_o        = running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_q <= '0;
    end else begin
      b_q.valid <= axi_bvalid_i && axi_bready_o;
      if (axi_bvalid_i && axi_bready_o) begin
        b_q.id   <= axi_bid_i;
        b_q.resp <= axi_bresp_i;
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < L2Banks; b++) begin
      axi_bank_wrsp_o[b]       = b_q;
      axi_bank_wrsp_o[b].valid = b_q.valid && (b_q.id[AxiIdW-1-:L2BankW] == L2BankW'(b));
    end
  end

endmodule
