// Read line send to the bus

module tsd_mem_send
  import tsd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Lines complete in the read buffer
  input logic              read_send_done_i,
  input logic [AxiIdW-1:0] read_send_done_slot_i,

  // Line buffer read port and the slot's sticky error and transaction ID
  output logic                       send_read_buf_en_o,
  output logic [           AxiIdW:0] send_read_buf_addr_o,
  input  logic [BeatWords+BeatW-1:0] read_send_buf_data_i,
  output logic [         AxiIdW-1:0] send_port_slot_o,
  input  logic                       read_send_slot_err_i,
  input  logic [         TxnIdW-1:0] port_send_tid_i,

  // Slot free once its last row is read
  output logic              send_port_done_o,
  output logic [AxiIdW-1:0] send_port_done_slot_o,

  // Response channel
  output bus_beat_t mem_bus_beat_o,
  input  logic      bus_mem_beat_ready_i
);

  localparam int unsigned Slots = 1 << AxiIdW;
  localparam int unsigned SlotW = AxiIdW;
  localparam int unsigned BufRowW = BeatWords + BeatW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = 3;

  typedef struct packed {
    logic              valid;
    logic [TxnIdW-1:0] tid;
    logic              beat;
    logic              err;
  } send_meta_t;

  logic                              r_done;
  logic         [         SlotW-1:0] r_done_slot;
  logic                              send_slot_err;
  logic                              rd_done;
  logic                              send_queue_push;
  logic                              send_queue_ready;
  logic                              send_queue_valid;
  logic         [         SlotW-1:0] send_queue_slot;
  logic                              send_start;
  logic                              send_second_q;
  logic         [         SlotW-1:0] send_slot_q;
  logic         [         SlotW-1:0] send_slot;
  logic         [     OutCountW-1:0] send_used_q;
  logic                              send_pop;
  send_meta_t                        send_meta_q;
  logic         [       BufRowW-1:0] rbuf_rd_data;
  logic                              out_push;
  logic                              out_ready;
  logic                              out_valid;
  logic         [BufRowW+TxnIdW+1:0] out_data;

  // Connect the read engine and the port
  assign r_done                = read_send_done_i;
  assign r_done_slot           = read_send_done_slot_i;
  assign rbuf_rd_data          = read_send_buf_data_i;
  assign send_slot_err         = read_send_slot_err_i;
  assign send_read_buf_en_o    = send_start || send_second_q;
  assign send_read_buf_addr_o  = {send_slot, send_second_q};
  assign send_port_slot_o      = send_slot;
  assign send_port_done_o      = rd_done;
  assign send_port_done_slot_o = send_slot_q;

  // Queue a line for the bus once both beats are in
  assign send_queue_push = r_done;

  tsd_fifo #(
    .Depth(Slots),
    .Width(SlotW)
  ) u_send_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (send_queue_push),
    .in_ready_o (send_queue_ready),
    .in_data_i  (r_done_slot),
    .out_valid_o(send_queue_valid),
    .out_ready_i(send_start),
    .out_data_o (send_queue_slot)
  );

  // Read a line out as two back-to-back rows, reserving both output entries first
  assign send_start = send_queue_valid && !send_second_q &&
                      (send_used_q <= OutCountW'(OutDepth - BeatsPerLine));
  assign send_slot = send_second_q ? send_slot_q : send_queue_slot;
  assign rd_done = send_second_q;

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

  // Carry the beat header beside the buffer read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_meta_q <= '0;
    end else begin
      send_meta_q.valid <= send_start || send_second_q;
      send_meta_q.tid   <= port_send_tid_i;
      send_meta_q.beat  <= send_second_q;
      send_meta_q.err   <= send_slot_err;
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
    mem_bus_beat_o = '0;
    mem_bus_beat_o.valid = out_valid;
    {mem_bus_beat_o.tid, mem_bus_beat_o.beat, mem_bus_beat_o.err, mem_bus_beat_o.poison,
     mem_bus_beat_o.data} = out_data;
  end

  // Only the bound checker reads the queues' readies, because the send queue holds every slot
  // and output entries are reserved before a line is read out
  logic unused_ready;
  assign unused_ready = ^{send_queue_ready, out_ready};

endmodule
