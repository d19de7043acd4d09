// L2 bank tag and state array with the reset sweep

module tsd_l2_tags
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lookup read, row out in the next cycle
    input  logic                 lookup_tags_rd_en_i,
    input  logic    [L2SetW-1:0] lookup_tags_rd_set_i,
    output l2_tag_t [L2Ways-1:0] tags_lookup_row_o,

    // One way written per cycle
    input l2_tag_wr_t bank_tags_wr_i,
    input logic [L2Ways-1:0] bank_tags_wr_ways_i,

    // Sweep in progress
    output logic tags_bank_sweep_o
);

  localparam int unsigned TagRowBits = L2Ways * L2TagSlotW;

  logic                     sweep_q;
  (* dont_touch = "true" *)
  logic    [    L2Ways-1:0] sweep_ways_q;
  logic    [    L2SetW-1:0] sweep_set_q;
  logic                     wr_en;
  logic    [    L2SetW-1:0] wr_set;
  logic    [    L2Ways-1:0] wr_mask;
  logic    [TagRowBits-1:0] wr_row;
  logic    [TagRowBits-1:0] rd_row;
  l2_tag_t                  wr_entry;

  // Sweep every set once after reset, all ways at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == L2SetW'(L2SweepCycles - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign tags_bank_sweep_o = sweep_q;

  // Copy the sweep flag once per way for the write mask. Each copy drives one way's mask pins
  // alone, because the single flag behind a buffer tree missed the clock at the macro pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ways_q <= '1;
    end else if (sweep_q) begin
      sweep_ways_q <= {L2Ways{sweep_set_q != L2SetW'(L2SweepCycles - 1)}};
    end
  end

  // Choose between the sweep and the bank's write
  assign wr_en    = sweep_q || bank_tags_wr_i.valid;
  assign wr_set   = sweep_q ? sweep_set_q : bank_tags_wr_i.set;
  assign wr_entry = sweep_q ? '0 : bank_tags_wr_i.entry;

  // The bank registers its write's way as a one-hot mask, to keep the decode off the macro's
  // mask inputs
  assign wr_mask = sweep_ways_q | bank_tags_wr_ways_i;

  logic unused_way;
  assign unused_way = ^bank_tags_wr_i.way;

  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      wr_row[w*L2TagSlotW+:L2TagSlotW] = L2TagSlotW'(wr_entry);
    end
  end

  tsd_ram_1r1w_mask #(
      .Depth(L2Sets),
      .Width(TagRowBits),
      .SegW (L2TagSlotW)
  ) u_tag_ram (
      .clk_i    (clk_i),
      .rd_en_i  (lookup_tags_rd_en_i),
      .rd_addr_i(lookup_tags_rd_set_i),
      .rd_data_o(rd_row),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_set),
      .wr_mask_i(wr_mask),
      .wr_data_i(wr_row)
  );

  // Unpack the ways, dropping the spare bits of each slot
  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      tags_lookup_row_o[w] = l2_tag_t'(rd_row[w*L2TagSlotW+:L2TagEntryW]);
    end
  end

  logic unused_spare;
  always_comb begin
    unused_spare = 1'b0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      unused_spare ^= ^rd_row[w*L2TagSlotW+L2TagEntryW+:L2TagSlotW-L2TagEntryW];
    end
  end

endmodule
