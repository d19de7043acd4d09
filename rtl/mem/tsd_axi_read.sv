// AXI4 read engine

module tsd_axi_read
  import tsd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Line requests from the client, one slot and AXI ID each
  input  logic                 client_read_valid_i,
  output logic                 read_client_ready_o,
  input  logic [   AxiIdW-1:0] client_read_slot_i,
  input  logic [LineAddrW-1:0] client_read_line_i,

  // Hold off read data while the client cannot take a failed line
  input logic client_read_hold_i,

  // Line complete in the buffer
  output logic              read_client_done_o,
  output logic [AxiIdW-1:0] read_client_done_slot_o,
  output logic              read_client_done_err_o,
  output logic              read_client_done_decerr_o,

  // Line buffer read port and sticky slot error
  input  logic                       client_read_buf_en_i,
  input  logic [           AxiIdW:0] client_read_buf_addr_i,
  output logic [BeatWords+BeatW-1:0] read_client_buf_data_o,
  input  logic [         AxiIdW-1:0] client_read_err_slot_i,
  output logic                       read_client_slot_err_o,

  // AXI4 read channels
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

  localparam int unsigned Slots = 1 << AxiIdW;
  localparam int unsigned SlotW = AxiIdW;
  localparam int unsigned BufRowW = BeatWords + BeatW;
  localparam int unsigned BufDepth = Slots * BeatsPerLine;
  localparam int unsigned AddrQW = SlotW + LineAddrW;

  // AXI burst attributes of a line
  localparam logic [7:0] AxiLenLine = 8'd1;
  localparam logic [2:0] AxiSizeBeat = 3'd5;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheNormal = 4'b0011;
  localparam logic [2:0] AxiProtData = 3'b000;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    logic [SlotW-1:0]    id;
    logic                err;
    logic                decerr;
    logic [AxiUserW-1:0] poison;
    logic [AxiDataW-1:0] data;
  } r_stage_t;

  logic                  running_q;
  logic                  ar_valid;
  logic     [AddrQW-1:0] ar_head;
  logic                  r_valid_q;
  r_stage_t              r_q;
  logic                  r_take;
  logic                  r_beat;
  logic                  r_line_err;
  logic                  r_line_decerr;
  logic                  r_logs;
  logic     [ Slots-1:0] rd_beat_q;
  logic     [ Slots-1:0] rd_err_q;
  logic     [ Slots-1:0] rd_decerr_q;

  // Accept AXI responses only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Queue line requests for the address channel
  tsd_fifo #(
    .Depth(Slots),
    .Width(AddrQW)
  ) u_ar_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (client_read_valid_i),
    .in_ready_o (read_client_ready_o),
    .in_data_i  ({client_read_slot_i, client_read_line_i}),
    .out_valid_o(ar_valid),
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

  // Hold off read data while a failed line waits for the client. The reset level gates the
  // ready as well, because running_q falls only after the reset reaches its flop.
  assign r_logs        = r_valid_q && r_beat && r_line_err;
  assign axi_rready_o  = rst_ni && running_q && !client_read_hold_i && !r_logs;
  assign axi_arvalid_o = rst_ni && ar_valid;
  assign r_take        = axi_rvalid_i && axi_rready_o;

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
    end else if (client_read_valid_i || r_valid_q) begin
      if (client_read_valid_i) begin
        rd_beat_q[client_read_slot_i]   <= 1'b0;
        rd_err_q[client_read_slot_i]    <= 1'b0;
        rd_decerr_q[client_read_slot_i] <= 1'b0;
      end
      if (r_valid_q) begin
        rd_beat_q[r_q.id]   <= !r_beat;
        rd_err_q[r_q.id]    <= r_line_err;
        rd_decerr_q[r_q.id] <= r_line_decerr;
      end
    end
  end

  // Report the line once both beats are in
  assign read_client_done_o        = r_valid_q && r_beat;
  assign read_client_done_slot_o   = r_q.id;
  assign read_client_done_err_o    = r_line_err;
  assign read_client_done_decerr_o = r_line_decerr;
  assign read_client_slot_err_o    = rd_err_q[client_read_err_slot_i];

  // Line buffer, one row per beat
  tsd_ram_1r1w #(
    .Depth(BufDepth),
    .Width(BufRowW)
  ) u_read_buffer (
    .clk_i    (clk_i),
    .rd_en_i  (client_read_buf_en_i),
    .rd_addr_i(client_read_buf_addr_i),
    .rd_data_o(read_client_buf_data_o),
    .wr_en_i  (r_valid_q),
    .wr_addr_i({r_q.id, r_beat}),
    .wr_data_i({r_q.poison, r_q.data})
  );

  // The beat count decides the burst end
  logic unused_inputs;
  assign unused_inputs = axi_rlast_i;

endmodule
