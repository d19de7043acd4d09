// Response data channel

module tsd_bus_beats
  import tsd_pkg::*;
#(
  parameter  int unsigned NumCores = 8,
  localparam int unsigned NumReq   = NumCores + 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Sources, the memory side last
  input  bus_beat_t [NumReq-1:0] agent_beats_beat_i,
  output logic      [NumReq-1:0] beats_agent_ready_o,

  // Broadcast of the taken beat, one cycle later
  output bus_beat_t beats_agent_beat_o,

  // Last beat of a line
  output logic              beats_ids_free_o,
  output logic [TxnIdW-1:0] beats_ids_tid_o
);

  typedef struct packed {
    logic [TxnIdW-1:0]    tid;
    logic                 beat;
    logic                 err;
    logic [BeatWords-1:0] poison;
    logic [BeatW-1:0]     data;
  } beat_body_t;

  logic                    running_q;
  logic                    second_q;
  logic       [NumReq-1:0] second_src_q;
  logic       [NumReq-1:0] source_valid;
  logic       [NumReq-1:0] rr_pick;
  logic       [NumReq-1:0] ready;
  logic       [NumReq-1:0] taken;
  logic                    any_taken;
  logic                    first_taken;
  beat_body_t              taken_body;
  logic                    beat_valid_q;
  logic                    beat_last_q;
  beat_body_t              beat_body_q;

  // Hold off every source while the fabric is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Pick a source for beat 0, or take beat 1 from the source of last cycle's beat 0
  always_comb begin
    for (int unsigned s = 0; s < NumReq; s++) begin
      source_valid[s] = agent_beats_beat_i[s].valid;
    end
  end

  tsd_bus_rr #(
    .Width(NumReq)
  ) u_rr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (source_valid),
    .advance_i(first_taken),
    .winner_i (taken),
    .grant_o  (rr_pick)
  );

  assign ready       = running_q ? (second_q ? second_src_q : rr_pick) : '0;
  assign taken       = ready & source_valid;
  assign any_taken   = |taken;
  assign first_taken = any_taken & ~second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= 1'b0;
    end else begin
      second_q <= first_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_taken) begin
      second_src_q <= taken;
    end
  end

  // Register the taken beat for the broadcast
  always_comb begin
    taken_body = '0;
    for (int unsigned s = 0; s < NumReq; s++) begin
      taken_body |= beat_body_t
'{
        tid: agent_beats_beat_i[s].tid,
        beat: agent_beats_beat_i[s].beat,
        err: agent_beats_beat_i[s].err,
        poison: agent_beats_beat_i[s].poison,
        data: agent_beats_beat_i[s].data
      }
      & {$bits(
        beat_body_t
      ) {taken[s]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= any_taken;
      beat_last_q  <= any_taken & second_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_taken) begin
      beat_body_q <= taken_body;
    end
  end

  assign beats_agent_ready_o = ready;
  assign beats_agent_beat_o = '{
      valid: beat_valid_q,
      tid: beat_body_q.tid,
      beat: beat_body_q.beat,
      err: beat_body_q.err,
      poison: beat_body_q.poison,
      data: beat_body_q.data
    };
  assign beats_ids_free_o = beat_last_q;
  assign beats_ids_tid_o = beat_body_q.tid;

endmodule
