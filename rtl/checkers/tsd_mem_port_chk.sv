// Memory port checker

module tsd_mem_port_chk
  import tsd_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,

  // Bus agent
  input bus_req_t            mem_bus_req_o,
  input bus_snoop_t          bus_mem_snoop_i,
  input bus_sresp_t          mem_bus_sresp_o,
  input bus_commit_t         bus_mem_commit_i,
  input bus_beat_t           mem_bus_beat_o,
  input logic                bus_mem_beat_ready_i,
  input bus_cmpl_t           mem_bus_cmpl_o,

  // AXI4 master
  input axi_req_t            mem_axi_req_o,
  input axi_rsp_t            axi_mem_rsp_i,

  // Internal queues
  input logic                ar_push,
  input logic                ar_queue_ready,
  input logic                wq_push,
  input logic                wq_ready,

  // Beat reservations and slot reservations
  input logic                rd_take_t,
  input logic                rd_want_t,
  input logic                rd_rsv_own_t,
  input logic [5:0]          rd_free_count,
  input logic [3:0]          rd_rsv_holds,
  input logic [3:0]          rd_rsv_ahead,
  input logic                wr_take_t,
  input logic                wr_want_t,
  input logic                wr_rsv_own_t,
  input logic [5:0]          wr_free_count,
  input logic [3:0]          wr_rsv_holds,
  input logic [3:0]          wr_rsv_ahead
);

  localparam int unsigned AxiIds = 1 << AxiIdW;

  logic                 ar_take;
  logic                 aw_take;
  logic                 w_take;
  logic                 r_take;
  logic                 b_take;
  logic                 beat_take;
  logic [AxiIds-1:0]    rd_busy_q;
  logic [AxiIds-1:0]    wr_busy_q;
  logic [AxiIds-1:0]    r_beat_q;
  logic                 w_beat_q;
  logic                 commit_read;
  logic                 commit_write;

  // Lines with an ordered transaction in progress at the memory side, by transaction ID
  // Reads are tracked by transaction ID, writes by requester entry, because a write's ID is
  // freed with its last beat and can be reused before the write is acknowledged.
  localparam int unsigned WriteKeys = 1 << (AgentW + SrcTagW);

  logic [TxnIds-1:0]    line_rd_q;
  logic [LineAddrW-1:0] rd_line_q[TxnIds];
  logic [WriteKeys-1:0] line_wr_q;
  logic [LineAddrW-1:0] wr_line_q[WriteKeys];
  logic [AgentW+SrcTagW-1:0] commit_key;
  logic [AgentW+SrcTagW-1:0] cmpl_key;
  logic                 line_clash;
  logic                 cmpl_match;

  assign ar_take   = mem_axi_req_o.ar_valid && axi_mem_rsp_i.ar_ready;
  assign aw_take   = mem_axi_req_o.aw_valid && axi_mem_rsp_i.aw_ready;
  assign w_take    = mem_axi_req_o.w_valid && axi_mem_rsp_i.w_ready;
  assign r_take    = axi_mem_rsp_i.r_valid && mem_axi_req_o.r_ready;
  assign b_take    = axi_mem_rsp_i.b_valid && mem_axi_req_o.b_ready;
  assign beat_take = mem_bus_beat_o.valid && bus_mem_beat_ready_i;

  // ---------------------------------------------------------------------------------------------
  // AXI4 handshakes

  // Hold address, data and payload until taken
  a_ar_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.ar_valid && !axi_mem_rsp_i.ar_ready |=> mem_axi_req_o.ar_valid &&
      $stable(mem_axi_req_o.ar));

  a_aw_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.aw_valid && !axi_mem_rsp_i.aw_ready |=> mem_axi_req_o.aw_valid &&
      $stable(mem_axi_req_o.aw));

  a_w_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.w_valid && !axi_mem_rsp_i.w_ready |=> mem_axi_req_o.w_valid &&
      $stable(mem_axi_req_o.w));

  a_r_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_mem_rsp_i.r_valid && !mem_axi_req_o.r_ready |=> axi_mem_rsp_i.r_valid &&
      $stable(axi_mem_rsp_i.r));

  a_b_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_mem_rsp_i.b_valid && !mem_axi_req_o.b_ready |=> axi_mem_rsp_i.b_valid &&
      $stable(axi_mem_rsp_i.b));

  // Issue only full-line INCR bursts of 32-byte beats
  a_ar_line: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.ar_valid |-> (mem_axi_req_o.ar.len == 8'd1) &&
      (mem_axi_req_o.ar.size == 3'd5) && (mem_axi_req_o.ar.burst == 2'b01) &&
      (mem_axi_req_o.ar.addr[OffsetW-1:0] == '0));

  a_aw_line: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.aw_valid |-> (mem_axi_req_o.aw.len == 8'd1) &&
      (mem_axi_req_o.aw.size == 3'd5) && (mem_axi_req_o.aw.burst == 2'b01) &&
      (mem_axi_req_o.aw.addr[OffsetW-1:0] == '0));

  a_w_strb: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.w_valid |-> (mem_axi_req_o.w.strb == '1));

  // Keep the AXI master quiet while in reset
  a_axi_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !mem_axi_req_o.ar_valid && !mem_axi_req_o.aw_valid && !mem_axi_req_o.w_valid &&
      !mem_axi_req_o.r_ready && !mem_axi_req_o.b_ready);

  // ---------------------------------------------------------------------------------------------
  // IDs and burst ends

  // Track IDs in flight and the beat expected next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      wr_busy_q <= '0;
      r_beat_q  <= '0;
      w_beat_q  <= 1'b0;
    end else begin
      if (ar_take) begin
        rd_busy_q[mem_axi_req_o.ar.id] <= 1'b1;
      end
      if (r_take) begin
        r_beat_q[axi_mem_rsp_i.r.id] <= !r_beat_q[axi_mem_rsp_i.r.id];
        if (axi_mem_rsp_i.r.last) begin
          rd_busy_q[axi_mem_rsp_i.r.id] <= 1'b0;
        end
      end
      if (aw_take) begin
        wr_busy_q[mem_axi_req_o.aw.id] <= 1'b1;
      end
      if (b_take) begin
        wr_busy_q[axi_mem_rsp_i.b.id] <= 1'b0;
      end
      if (w_take) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  // Reuse an ID only after its burst has ended
  a_ar_id_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_take |-> !rd_busy_q[mem_axi_req_o.ar.id]);

  a_aw_id_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_take |-> !wr_busy_q[mem_axi_req_o.aw.id]);

  a_r_id_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> rd_busy_q[axi_mem_rsp_i.r.id]);

  a_b_id_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_take |-> wr_busy_q[axi_mem_rsp_i.b.id]);

  // Mark the second beat of every burst as the last
  a_wlast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_axi_req_o.w_valid |-> (mem_axi_req_o.w.last == w_beat_q));

  a_rlast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_take |-> (axi_mem_rsp_i.r.last == r_beat_q[axi_mem_rsp_i.r.id]));

  // ---------------------------------------------------------------------------------------------
  // Bus agent

  // Make no request in this build
  a_no_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !mem_bus_req_o.valid);

  // Answer every broadcast three cycles later, and never claim a copy or ownership
  a_sresp_timing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_mem_snoop_i.valid |-> ##3 mem_bus_sresp_o.valid &&
      (mem_bus_sresp_o.tid == $past(bus_mem_snoop_i.tid, 3)));

  a_sresp_only: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_sresp_o.valid |-> $past(bus_mem_snoop_i.valid, 3));

  a_sresp_bits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_sresp_o.valid |-> !mem_bus_sresp_o.shared && !mem_bus_sresp_o.owner);

  // Expect the commit of every broadcast four cycles later
  a_commit_timing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus_mem_snoop_i.valid |-> ##4 bus_mem_commit_i.valid &&
      (bus_mem_commit_i.tid == $past(bus_mem_snoop_i.tid, 4)));

  // Hold a beat until taken and send beat 1 right after beat 0
  a_beat_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_beat_o.valid && !bus_mem_beat_ready_i |=> mem_bus_beat_o.valid &&
      $stable(mem_bus_beat_o));

  a_beat_pair: assert property (@(posedge clk_i) disable iff (!rst_ni)
    beat_take && !mem_bus_beat_o.beat |=> mem_bus_beat_o.valid && mem_bus_beat_o.beat &&
      (mem_bus_beat_o.tid == $past(mem_bus_beat_o.tid)));

  a_beat_first: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_beat_o.valid && mem_bus_beat_o.beat |-> $past(beat_take && !mem_bus_beat_o.beat) ||
      $past(mem_bus_beat_o.valid && mem_bus_beat_o.beat));

  // ---------------------------------------------------------------------------------------------
  // One ordered transaction per line

  assign commit_read  = bus_mem_commit_i.valid && !bus_mem_commit_i.killed &&
                        !bus_mem_commit_i.owner &&
                        ((bus_mem_commit_i.cmd == CMD_READ_SHARED) ||
                         (bus_mem_commit_i.cmd == CMD_READ_UNIQUE));
  assign commit_write = bus_mem_commit_i.valid && !bus_mem_commit_i.killed &&
                        ((bus_mem_commit_i.cmd == CMD_WRITE_BACK) ||
                         (bus_mem_commit_i.owner &&
                          ((bus_mem_commit_i.cmd == CMD_CLEAN_SHARED) ||
                           (bus_mem_commit_i.cmd == CMD_CLEAN_INVALID) ||
                           (bus_mem_commit_i.cmd == CMD_BACK_INVALIDATE))));

  // Find a line already in progress
  assign commit_key = {bus_mem_commit_i.src, bus_mem_commit_i.src_tag};
  assign cmpl_key   = {mem_bus_cmpl_o.dst, mem_bus_cmpl_o.src_tag};
  assign cmpl_match = line_wr_q[cmpl_key];

  always_comb begin
    line_clash = 1'b0;
    for (int t = 0; t < TxnIds; t++) begin
      if (line_rd_q[t] && (rd_line_q[t] == bus_mem_commit_i.line)) begin
        line_clash = 1'b1;
      end
    end
    for (int k = 0; k < WriteKeys; k++) begin
      if (line_wr_q[k] && (wr_line_q[k] == bus_mem_commit_i.line)) begin
        line_clash = 1'b1;
      end
    end
  end

  // Hold a read until its last beat is sent and a write until it is acknowledged
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_rd_q <= '0;
      line_wr_q <= '0;
    end else begin
      if (beat_take && mem_bus_beat_o.beat) begin
        line_rd_q[mem_bus_beat_o.tid] <= 1'b0;
      end
      if (mem_bus_cmpl_o.valid) begin
        line_wr_q[cmpl_key] <= 1'b0;
      end
      if (commit_read) begin
        line_rd_q[bus_mem_commit_i.tid] <= 1'b1;
      end
      if (commit_write) begin
        line_wr_q[commit_key] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_read) begin
      rd_line_q[bus_mem_commit_i.tid] <= bus_mem_commit_i.line;
    end
    if (commit_write) begin
      wr_line_q[commit_key] <= bus_mem_commit_i.line;
    end
  end

  // Reads and writes to one line need no ordering here because the bus never orders a second
  // data transaction to a line until the first is done at the memory side.
  a_one_per_line: assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_read || commit_write |-> !line_clash);

  a_cmpl_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_bus_cmpl_o.valid |-> cmpl_match);

  // ---------------------------------------------------------------------------------------------
  // Queues

  // Never push into a full queue, because each is sized for every slot
  a_ar_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_push |-> ar_queue_ready);

  a_aw_queue: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wq_push |-> wq_ready);

  // ---------------------------------------------------------------------------------------------
  // Progress

  logic [2:0] r_stall_q;
  logic [2:0] b_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_stall_q <= '0;
      b_stall_q <= '0;
    end else begin
      r_stall_q <= mem_axi_req_o.r_ready ? '0 :
                   ((r_stall_q == 3'd7) ? r_stall_q : r_stall_q + 3'd1);
      b_stall_q <= mem_axi_req_o.b_ready ? '0 :
                   ((b_stall_q == 3'd7) ? b_stall_q : b_stall_q + 3'd1);
    end
  end

  // Refuse AXI responses for at most three cycles in a row
  a_r_stall: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_stall_q <= 3'd3);

  a_b_stall: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_stall_q <= 3'd3);

  // ---------------------------------------------------------------------------------------------
  // Slot reservations

  // Give the slots kept for held reservations only to their requesters
  a_rsv_rd_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rd_free_count >= 6'(rd_rsv_holds)) && !(rd_take_t && rd_rsv_own_t) |=>
      (rd_free_count >= 6'($past(rd_rsv_holds))));

  a_rsv_wr_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wr_free_count >= 6'(wr_rsv_holds)) && !(wr_take_t && wr_rsv_own_t) |=>
      (wr_free_count >= 6'($past(wr_rsv_holds))));

  // Never kill a held requester while more slots are free than older held reservations need
  a_rsv_rd_served: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsv_own_t && rd_want_t |-> (rd_free_count <= 6'(rd_rsv_ahead)));

  a_rsv_wr_served: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsv_own_t && wr_want_t |-> (wr_free_count <= 6'(wr_rsv_ahead)));

  // Count only the other held reservations as older than a held requester's own
  a_rsv_rd_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsv_own_t |-> (rd_rsv_ahead < rd_rsv_holds));

  a_rsv_wr_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_rsv_own_t |-> (wr_rsv_ahead < wr_rsv_holds));

endmodule
