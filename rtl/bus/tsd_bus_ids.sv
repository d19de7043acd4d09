// Transaction ID pool

module tsd_bus_ids
  import tsd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation at the A2 grant
  input  logic              arb_ids_alloc_i,
  output logic              ids_arb_avail_o,
  output logic [TxnIdW-1:0] ids_arb_tid_o,

  // Release at kill or dataless commit
  input logic              commit_ids_free_i,
  input logic [TxnIdW-1:0] commit_ids_tid_i,

  // Release at the last beat
  input logic              beats_ids_free_i,
  input logic [TxnIdW-1:0] beats_ids_tid_i
);

  logic [TxnIds-1:0] free_q;
  logic [TxnIds-1:0] free_d;
  logic [TxnIds-1:0] alloc_mask;
  logic [TxnIds-1:0] commit_mask;
  logic [TxnIds-1:0] beat_mask;
  logic [TxnIds-1:0] free_skip;
  logic              next_valid_q;
  logic [TxnIdW-1:0] next_tid_q;
  logic              keep_valid;
  logic [TxnIdW-1:0] keep_tid;
  logic              skip_valid;
  logic [TxnIdW-1:0] skip_tid;
  logic              next_valid_d;
  logic [TxnIdW-1:0] next_tid_d;

  // Decode this cycle's allocation and releases
  always_comb begin
    for (int unsigned i = 0; i < TxnIds; i++) begin
      alloc_mask[i]  = arb_ids_alloc_i & (next_tid_q == TxnIdW'(i));
      commit_mask[i] = commit_ids_free_i & (commit_ids_tid_i == TxnIdW'(i));
      beat_mask[i]   = beats_ids_free_i & (beats_ids_tid_i == TxnIdW'(i));
      free_skip[i]   = free_q[i] & (next_tid_q != TxnIdW'(i));
    end
  end

  assign free_d = (free_q & ~alloc_mask) | commit_mask | beat_mask;

  // Pick the next ID both ways so the late allocation only steers a mux
  always_comb begin
    keep_valid = 1'b0;
    keep_tid   = '0;
    skip_valid = 1'b0;
    skip_tid   = '0;
    for (int i = TxnIds - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        keep_valid = 1'b1;
        keep_tid   = TxnIdW'(i);
      end
      if (free_skip[i]) begin
        skip_valid = 1'b1;
        skip_tid   = TxnIdW'(i);
      end
    end
  end

  assign next_valid_d = arb_ids_alloc_i ? skip_valid : keep_valid;
  assign next_tid_d   = arb_ids_alloc_i ? skip_tid : keep_tid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q       <= '1;
      next_valid_q <= 1'b1;
      next_tid_q   <= '0;
    end else begin
      free_q       <= free_d;
      next_valid_q <= next_valid_d;
      next_tid_q   <= next_tid_d;
    end
  end

  assign ids_arb_avail_o = next_valid_q;
  assign ids_arb_tid_o   = next_tid_q;

endmodule
