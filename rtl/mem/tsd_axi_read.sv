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

  // AXI4 master, read channels only
  output axi_req_t read_axi_req_o,
  input  axi_rsp_t axi_read_rsp_i
);

  localparam int unsigned Slots = 1 << AxiIdW;
  localparam int unsigned SlotW = AxiIdW;
  localparam int unsigned BufRowW = BeatWords + BeatW;
  localparam int unsigned BufDepth = Slots * BeatsPerLine;
  localparam int unsigned AddrQW = SlotW + LineAddrW;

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
    .out_ready_i(axi_read_rsp_i.ar_ready),
    .out_data_o (ar_head)
  );

  assign r_logs = r_valid_q && r_beat && r_line_err;
  assign r_take = axi_read_rsp_i.r_valid && read_axi_req_o.r_ready;

  // Drive the address channel from the queue head. Read data is held off while a failed line
  // waits for the client. The reset level gates the ready as well, because running_q falls
  // only after the reset reaches its flop.
  always_comb begin
    read_axi_req_o          = '0;
    read_axi_req_o.ar.id    = ar_head[AddrQW-1-:SlotW];
    read_axi_req_o.ar.addr  = {ar_head[LineAddrW-1:0], {OffsetW{1'b0}}};
    read_axi_req_o.ar.len   = AxiLenLine;
    read_axi_req_o.ar.size  = AxiSizeBeat;
    read_axi_req_o.ar.burst = AxiBurstIncr;
    read_axi_req_o.ar.cache = AxiCacheNormal;
    read_axi_req_o.ar.prot  = AxiProtData;
    read_axi_req_o.ar_valid = rst_ni && ar_valid;
    read_axi_req_o.r_ready  = rst_ni && running_q && !client_read_hold_i && !r_logs;
  end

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
      r_q.id     <= axi_read_rsp_i.r.id;
      r_q.err    <= axi_read_rsp_i.r.resp[1];
      r_q.decerr <= (axi_read_rsp_i.r.resp == AxiRespDecerr);
      r_q.poison <= axi_read_rsp_i.r.user;
      r_q.data   <= axi_read_rsp_i.r.data;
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

  // The beat count decides the burst end, and the write channels belong to the write engine
  logic unused_inputs;
  assign unused_inputs = ^{axi_read_rsp_i.r.last, axi_read_rsp_i.aw_ready, axi_read_rsp_i.w_ready,
                           axi_read_rsp_i.b, axi_read_rsp_i.b_valid};

endmodule
