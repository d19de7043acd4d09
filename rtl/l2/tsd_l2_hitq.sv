// L2 bank hit-data queue

module tsd_l2_hitq
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Reservation at T+2, data and resolution at T+4, in order
    input  logic                       lookup_hitq_reserve_i,
    input  l2_hit_resolve_t            lookup_hitq_resolve_i,
    input  l2_line_t                   data_hitq_line_i,
    output logic            [L2HitW:0] hitq_lookup_count_o,

    // Beats to the response channel
    output bus_beat_t hitq_bus_beat_o,
    input  logic      bus_hitq_beat_ready_i
);

  typedef struct packed {
    logic              send;
    logic [TxnIdW-1:0] tid;
  } meta_t;

  l2_line_t                  line_q     [L2HitLines];
  meta_t                     meta_q     [L2HitLines];
  logic     [L2HitLines-1:0] resolved_q;
  logic     [    L2HitW-1:0] tail_q;
  logic     [    L2HitW-1:0] mid_q;
  logic     [    L2HitW-1:0] head_q;
  logic     [      L2HitW:0] count_q;
  logic                      beat_q;
  logic                      head_ready;
  logic                      head_drop;
  logic                      head_sent;
  logic                      head_free;

  assign head_ready = (count_q != '0) && resolved_q[head_q];
  assign head_drop  = head_ready && !meta_q[head_q].send;
  assign head_sent  = hitq_bus_beat_o.valid && bus_hitq_beat_ready_i && beat_q;
  assign head_free  = head_drop || head_sent;

  // Move the pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q  <= '0;
      mid_q   <= '0;
      head_q  <= '0;
      count_q <= '0;
    end else begin
      if (lookup_hitq_reserve_i) begin
        tail_q <= tail_q + 1'b1;
      end
      if (lookup_hitq_resolve_i.valid) begin
        mid_q <= mid_q + 1'b1;
      end
      if (head_free) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + (L2HitW + 1)'(lookup_hitq_reserve_i) - (L2HitW + 1)'(head_free);
    end
  end

  // Resolve the oldest reserved entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolved_q <= '0;
    end else begin
      if (lookup_hitq_reserve_i) begin
        resolved_q[tail_q] <= 1'b0;
      end
      if (lookup_hitq_resolve_i.valid) begin
        resolved_q[mid_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_hitq_resolve_i.valid) begin
      line_q[mid_q] <= data_hitq_line_i;
      meta_q[mid_q] <= '{send: lookup_hitq_resolve_i.send, tid: lookup_hitq_resolve_i.tid};
    end
  end

  // Send the head's two beats back to back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else if (hitq_bus_beat_o.valid && bus_hitq_beat_ready_i) begin
      beat_q <= !beat_q;
    end
  end

  always_comb begin
    hitq_bus_beat_o        = '0;
    hitq_bus_beat_o.valid  = head_ready && meta_q[head_q].send;
    hitq_bus_beat_o.tid    = meta_q[head_q].tid;
    hitq_bus_beat_o.beat   = beat_q;
    hitq_bus_beat_o.poison = line_q[head_q].poison[beat_q*BeatWords+:BeatWords];
    hitq_bus_beat_o.data   = line_q[head_q].data[beat_q*BeatW+:BeatW];
  end

  assign hitq_lookup_count_o = count_q;

endmodule
