// AXI4 write engine

module tsd_axi_write
  import tsd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Line data from the client into the slot's buffer rows
  input logic                client_write_beat_valid_i,
  input logic [  AxiIdW-1:0] client_write_beat_slot_i,
  input logic                client_write_beat_index_i,
  input logic [AxiUserW-1:0] client_write_beat_poison_i,
  input logic [AxiDataW-1:0] client_write_beat_data_i,

  // Line requests from the client once both beats are written
  input  logic                 client_write_valid_i,
  output logic                 write_client_ready_o,
  input  logic [   AxiIdW-1:0] client_write_slot_i,
  input  logic [LineAddrW-1:0] client_write_line_i,

  // Hold off write responses while the client cannot take one
  input logic client_write_hold_i,

  // Write response
  output logic              write_client_done_o,
  output logic [AxiIdW-1:0] write_client_done_slot_o,
  output logic              write_client_done_err_o,
  output logic              write_client_done_decerr_o,

  // AXI4 master, write channels only
  output axi_req_t write_axi_req_o,
  input  axi_rsp_t axi_write_rsp_i
);

  localparam int unsigned Slots = 1 << AxiIdW;
  localparam int unsigned SlotW = AxiIdW;
  localparam int unsigned BufDepth = Slots * BeatsPerLine;
  localparam int unsigned BufRowW = BeatWords + BeatW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = 3;
  localparam int unsigned AddrQW = SlotW + LineAddrW;

  typedef struct packed {
    logic valid;
    logic last;
  } w_meta_t;

  typedef struct packed {
    logic                last;
    logic [AxiUserW-1:0] poison;
    logic [AxiDataW-1:0] data;
  } w_beat_t;

  logic                    running_q;
  logic                    aw_valid;
  logic                    w_valid;
  logic                    aw_queue_ready;
  logic    [   AddrQW-1:0] aw_head;
  logic                    wq_ready;
  logic                    wq_valid;
  logic    [    SlotW-1:0] wq_slot;
  logic                    w_start;
  logic                    w_second_q;
  logic    [    SlotW-1:0] w_slot_q;
  logic    [    SlotW-1:0] w_slot;
  logic    [OutCountW-1:0] w_used_q;
  logic                    w_pop;
  w_meta_t                 w_meta_q;
  logic    [  BufRowW-1:0] wbuf_rd_data;
  logic                    w_beat_push;
  logic                    w_fifo_ready;
  w_beat_t                 w_head;
  logic                    b_take;

  // Accept AXI responses only once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Queue the line for the address and data channels
  tsd_fifo #(
    .Depth(Slots),
    .Width(AddrQW)
  ) u_aw_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (client_write_valid_i),
    .in_ready_o (aw_queue_ready),
    .in_data_i  ({client_write_slot_i, client_write_line_i}),
    .out_valid_o(aw_valid),
    .out_ready_i(axi_write_rsp_i.aw_ready),
    .out_data_o (aw_head)
  );

  tsd_fifo #(
    .Depth(Slots),
    .Width(SlotW)
  ) u_w_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (client_write_valid_i),
    .in_ready_o (wq_ready),
    .in_data_i  (client_write_slot_i),
    .out_valid_o(wq_valid),
    .out_ready_i(w_start),
    .out_data_o (wq_slot)
  );

  assign write_client_ready_o = aw_queue_ready && wq_ready;

  // Read the line out for the data channel, in address order
  assign w_start = wq_valid && !w_second_q && (w_used_q <= OutCountW'(OutDepth - BeatsPerLine));
  assign w_slot = w_second_q ? w_slot_q : wq_slot;
  assign w_pop = write_axi_req_o.w_valid && axi_write_rsp_i.w_ready;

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
    .wr_en_i  (client_write_beat_valid_i),
    .wr_addr_i({client_write_beat_slot_i, client_write_beat_index_i}),
    .wr_data_i({client_write_beat_poison_i, client_write_beat_data_i})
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
    .out_valid_o(w_valid),
    .out_ready_i(axi_write_rsp_i.w_ready),
    .out_data_o (w_head)
  );

  // Drive the address and data channels from the queue heads. A write response is taken
  // unless the client holds it off, never in reset.
  always_comb begin
    write_axi_req_o          = '0;
    write_axi_req_o.aw.id    = aw_head[AddrQW-1-:SlotW];
    write_axi_req_o.aw.addr  = {aw_head[LineAddrW-1:0], {OffsetW{1'b0}}};
    write_axi_req_o.aw.len   = AxiLenLine;
    write_axi_req_o.aw.size  = AxiSizeBeat;
    write_axi_req_o.aw.burst = AxiBurstIncr;
    write_axi_req_o.aw.cache = AxiCacheNormal;
    write_axi_req_o.aw.prot  = AxiProtData;
    write_axi_req_o.aw_valid = rst_ni && aw_valid;
    write_axi_req_o.w.data   = w_head.data;
    write_axi_req_o.w.strb   = '1;
    write_axi_req_o.w.last   = w_head.last;
    write_axi_req_o.w.user   = w_head.poison;
    write_axi_req_o.w_valid  = rst_ni && w_valid;
    write_axi_req_o.b_ready  = rst_ni && running_q && !client_write_hold_i;
  end

  assign b_take                     = axi_write_rsp_i.b_valid && write_axi_req_o.b_ready;

  assign write_client_done_o        = b_take;
  assign write_client_done_slot_o   = axi_write_rsp_i.b.id;
  assign write_client_done_err_o    = axi_write_rsp_i.b.resp[1];
  assign write_client_done_decerr_o = (axi_write_rsp_i.b.resp == AxiRespDecerr);

  // Only the bound checker reads the beat queue's ready, because output entries are
  // reserved before a line is read out
  logic unused_ready;
  assign unused_ready = w_fifo_ready;

  // The read channels belong to the read engine
  logic unused_inputs;
  assign unused_inputs = ^{axi_write_rsp_i.ar_ready, axi_write_rsp_i.r, axi_write_rsp_i.r_valid};

endmodule
