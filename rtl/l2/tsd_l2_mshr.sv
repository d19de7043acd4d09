// L2 bank MSHR file

module tsd_l2_mshr
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup
    input  l2_alloc_t               lookup_mshr_alloc_i,
    output l2_hold_t  [L2Mshrs-1:0] mshr_lookup_hold_o,
    output logic      [  L2MshrW:0] mshr_lookup_free_o,
    input  l2_notice_t              lookup_mshr_notice_i,

    // Bus
    input  bus_commit_t bus_mshr_commit_i,
    input  bus_beat_t   bus_mshr_beat_i,
    output bus_req_t    mshr_bus_req_o,
    input  logic        bus_mshr_req_ready_i,
    output bus_beat_t   mshr_bus_beat_o,
    input  logic        bus_mshr_beat_ready_i,
    output bus_cmpl_t   mshr_bus_cmpl_o,
    input  logic        bus_mshr_cmpl_ready_i,

    // AXI
    output l2_rd_req_t  mshr_mem_rd_o,
    input  logic        mem_mshr_rd_ready_i,
    input  l2_rd_beat_t mem_mshr_rd_i,
    output l2_wr_beat_t mshr_mem_wr_o,
    input  logic        mem_mshr_wr_ready_i,
    input  l2_wr_rsp_t  mem_mshr_wrsp_i,

    // Data array
    output l2_data_rd_t               mshr_data_rd_o,
    input  logic                      data_mshr_rd_go_i,
    input  logic                      data_mshr_rd_done_i,
    input  logic        [L2MshrW-1:0] data_mshr_rd_index_i,
    input  l2_line_t                  data_mshr_rd_line_i,
    input  logic                      data_mshr_rd_fixed_i,
    output l2_data_rd_t               mshr_data_wr_o,
    output l2_line_t                  mshr_data_wr_line_o,
    input  logic                      data_mshr_wr_go_i,

    // Tag write
    output l2_tag_wr_t mshr_tag_wr_o,
    input  logic       tag_mshr_wr_go_i
);

  // Per-entry signals
  l2_alloc_t   [L2Mshrs-1:0] entry_alloc;
  logic        [L2Mshrs-1:0] entry_done;
  logic        [L2Mshrs-1:0] entry_rd_req;
  logic        [L2Mshrs-1:0] entry_rd_go;
  l2_rd_beat_t [L2Mshrs-1:0] entry_rd_beat;
  l2_wr_beat_t [L2Mshrs-1:0] entry_wr;
  logic        [L2Mshrs-1:0] entry_wr_go;
  l2_wr_rsp_t  [L2Mshrs-1:0] entry_wrsp;
  logic        [L2Mshrs-1:0] entry_bi_req;
  logic        [L2Mshrs-1:0] entry_bi_go;
  logic        [L2Mshrs-1:0] entry_data_rd_req;
  logic        [L2Mshrs-1:0] entry_data_rd_go;
  logic        [L2Mshrs-1:0] entry_data_rd_done;
  logic        [L2Mshrs-1:0] entry_data_wr_req;
  logic        [L2Mshrs-1:0] entry_data_wr_now;
  l2_line_t    [L2Mshrs-1:0] entry_data_wr_line;
  logic        [L2Mshrs-1:0] entry_data_wr_go;
  l2_tag_wr_t  [L2Mshrs-1:0] entry_tag_wr;
  logic        [L2Mshrs-1:0] entry_tag_wr_go;
  bus_beat_t   [L2Mshrs-1:0] entry_beat;
  logic        [L2Mshrs-1:0] entry_beat_go;
  bus_cmpl_t   [L2Mshrs-1:0] entry_cmpl;
  logic        [L2Mshrs-1:0] entry_cmpl_go;

  // Grants
  logic        [L2Mshrs-1:0] free;
  logic        [L2Mshrs-1:0] alloc_pick;
  logic        [L2Mshrs-1:0] rd_gnt;
  logic        [L2Mshrs-1:0] bi_gnt;
  logic        [L2Mshrs-1:0] data_rd_gnt;
  logic        [L2Mshrs-1:0] data_wr_gnt;
  logic        [L2Mshrs-1:0] tag_wr_gnt;
  logic        [L2Mshrs-1:0] cmpl_gnt;
  logic        [L2Mshrs-1:0] beat_gnt;
  logic        [L2Mshrs-1:0] wr_gnt;
  logic        [L2Mshrs-1:0] beat_req;
  logic        [L2Mshrs-1:0] wr_req;
  logic        [L2Mshrs-1:0] tag_wr_req;
  logic        [L2Mshrs-1:0] cmpl_req;

  // Place the entries
  for (genvar m = 0; m < L2Mshrs; m++) begin : gen_entry
    always_comb begin
      entry_alloc[m] = lookup_mshr_alloc_i;
      entry_alloc[m].valid = lookup_mshr_alloc_i.valid && alloc_pick[m];
      entry_rd_beat[m] = mem_mshr_rd_i;
      entry_rd_beat[m].valid = mem_mshr_rd_i.valid && (mem_mshr_rd_i.id[L2MshrW-1:0] == L2MshrW'(m));
      entry_wrsp[m] = mem_mshr_wrsp_i;
      entry_wrsp[m].valid    = mem_mshr_wrsp_i.valid &&
                               (mem_mshr_wrsp_i.id[L2MshrW-1:0] == L2MshrW'(m));
    end

    assign entry_data_rd_done[m] = data_mshr_rd_done_i && (data_mshr_rd_index_i == L2MshrW'(m));

    tsd_l2_mshr_entry #(
        .BankId(BankId),
        .Index (L2MshrW'(m))
    ) u_entry (
        .clk_i                    (clk_i),
        .rst_ni                   (rst_ni),
        .file_entry_alloc_i       (entry_alloc[m]),
        .entry_file_hold_o        (mshr_lookup_hold_o[m]),
        .entry_file_done_o        (entry_done[m]),
        .bus_entry_commit_i       (bus_mshr_commit_i),
        .bus_entry_beat_i         (bus_mshr_beat_i),
        .file_entry_notice_i      (lookup_mshr_notice_i),
        .entry_file_rd_req_o      (entry_rd_req[m]),
        .file_entry_rd_go_i       (entry_rd_go[m]),
        .mem_entry_rd_i           (entry_rd_beat[m]),
        .entry_file_wr_o          (entry_wr[m]),
        .file_entry_wr_go_i       (entry_wr_go[m]),
        .mem_entry_wrsp_i         (entry_wrsp[m]),
        .entry_file_bi_req_o      (entry_bi_req[m]),
        .file_entry_bi_go_i       (entry_bi_go[m]),
        .entry_file_data_rd_req_o (entry_data_rd_req[m]),
        .file_entry_data_rd_go_i  (entry_data_rd_go[m]),
        .file_entry_data_rd_done_i(entry_data_rd_done[m]),
        .file_entry_data_rd_line_i(data_mshr_rd_line_i),
        .file_entry_data_rd_fixed_i(data_mshr_rd_fixed_i),
        .entry_file_data_wr_req_o (entry_data_wr_req[m]),
        .entry_file_data_wr_now_o (entry_data_wr_now[m]),
        .entry_file_data_wr_line_o(entry_data_wr_line[m]),
        .file_entry_data_wr_go_i  (entry_data_wr_go[m]),
        .entry_file_tag_wr_o      (entry_tag_wr[m]),
        .file_entry_tag_wr_go_i   (entry_tag_wr_go[m]),
        .entry_file_beat_o        (entry_beat[m]),
        .file_entry_beat_go_i     (entry_beat_go[m]),
        .entry_file_cmpl_o        (entry_cmpl[m]),
        .file_entry_cmpl_go_i     (entry_cmpl_go[m])
    );
  end

  // Allocate the lowest free entry
  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      free[m] = !mshr_lookup_hold_o[m].valid;
    end
  end

  assign alloc_pick = free & (~free + 1'b1);

  // Count an entry that finishes in this cycle as free. A reservation made now allocates two
  // cycles later, when the entry is idle, and the allocations of the two older reservations
  // are already subtracted by the lookup.
  always_comb begin
    mshr_lookup_free_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      mshr_lookup_free_o += (L2MshrW + 1)'(free[m] || entry_done[m]);
    end
  end

  // Arbitrate AXI reads
  tsd_l2_pick #(
      .N(L2Mshrs)
  ) u_rd_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (entry_rd_req),
      .ready_i(mem_mshr_rd_ready_i),
      .keep_i (1'b0),
      .gnt_o  (rd_gnt)
  );

  always_comb begin
    mshr_mem_rd_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (rd_gnt[m]) begin
        mshr_mem_rd_o.valid = 1'b1;
        mshr_mem_rd_o.id    = {BankId, L2MshrW'(m)};
        mshr_mem_rd_o.line  = mshr_lookup_hold_o[m].line;
      end
    end
  end

  assign entry_rd_go = rd_gnt & {L2Mshrs{mem_mshr_rd_ready_i}};

  // Arbitrate BackInvalidate requests
  tsd_l2_pick #(
      .N(L2Mshrs)
  ) u_bi_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (entry_bi_req),
      .ready_i(bus_mshr_req_ready_i),
      .keep_i (1'b0),
      .gnt_o  (bi_gnt)
  );

  always_comb begin
    mshr_bus_req_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (bi_gnt[m]) begin
        mshr_bus_req_o.valid   = 1'b1;
        mshr_bus_req_o.cmd     = CMD_BACK_INVALIDATE;
        mshr_bus_req_o.line    = mshr_lookup_hold_o[m].victim_line;
        mshr_bus_req_o.src_tag = SrcTagW'(m);
      end
    end
  end

  assign entry_bi_go = bi_gnt & {L2Mshrs{bus_mshr_req_ready_i}};

  // Arbitrate array reads, which wait for cycles without a hit read
  tsd_rr_arb #(
      .N(L2Mshrs)
  ) u_data_rd_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (entry_data_rd_req),
      .prio_i  ('0),
      .gnt_o   (data_rd_gnt),
      .accept_i(data_mshr_rd_go_i)
  );

  always_comb begin
    mshr_data_rd_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (data_rd_gnt[m]) begin
        mshr_data_rd_o.valid = 1'b1;
        mshr_data_rd_o.mshr = L2MshrW'(m);
        mshr_data_rd_o.set = mshr_lookup_hold_o[m].set;
        mshr_data_rd_o.way = mshr_lookup_hold_o[m].way;
        mshr_data_rd_o.line  = mshr_lookup_hold_o[m].victim_valid ?
                               mshr_lookup_hold_o[m].victim_line : mshr_lookup_hold_o[m].line;
      end
    end
  end

  assign entry_data_rd_go = data_rd_gnt & {L2Mshrs{data_mshr_rd_go_i}};

  // Arbitrate array writes
  tsd_rr_arb #(
      .N(L2Mshrs)
  ) u_data_wr_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (entry_data_wr_req),
      .prio_i  ('0),
      .gnt_o   (data_wr_gnt),
      .accept_i(data_mshr_wr_go_i)
  );

  always_comb begin
    mshr_data_wr_o      = '0;
    mshr_data_wr_line_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      // The granted entry says late whether its write can go, for the fill bypass
      if (data_wr_gnt[m]) begin
        mshr_data_wr_o.valid = entry_data_wr_now[m];
        mshr_data_wr_o.mshr  = L2MshrW'(m);
        mshr_data_wr_o.set   = mshr_lookup_hold_o[m].set;
        mshr_data_wr_o.way   = mshr_lookup_hold_o[m].way;
        mshr_data_wr_o.line  = mshr_lookup_hold_o[m].line;
        mshr_data_wr_line_o  = entry_data_wr_line[m];
      end
    end
  end

  assign entry_data_wr_go = data_wr_gnt & {L2Mshrs{data_mshr_wr_go_i}};

  // Arbitrate tag writes
  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      tag_wr_req[m] = entry_tag_wr[m].valid;
    end
  end

  tsd_rr_arb #(
      .N(L2Mshrs)
  ) u_tag_wr_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (tag_wr_req),
      .prio_i  ('0),
      .gnt_o   (tag_wr_gnt),
      .accept_i(tag_mshr_wr_go_i)
  );

  always_comb begin
    mshr_tag_wr_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (tag_wr_gnt[m]) begin
        mshr_tag_wr_o = entry_tag_wr[m];
      end
    end
  end

  assign entry_tag_wr_go = tag_wr_gnt & {L2Mshrs{tag_mshr_wr_go_i}};

  // Arbitrate completions
  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      cmpl_req[m] = entry_cmpl[m].valid;
    end
  end

  tsd_l2_pick #(
      .N(L2Mshrs)
  ) u_cmpl_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (cmpl_req),
      .ready_i(bus_mshr_cmpl_ready_i),
      .keep_i (1'b0),
      .gnt_o  (cmpl_gnt)
  );

  always_comb begin
    mshr_bus_cmpl_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (cmpl_gnt[m]) begin
        mshr_bus_cmpl_o = entry_cmpl[m];
      end
    end
  end

  assign entry_cmpl_go = cmpl_gnt & {L2Mshrs{bus_mshr_cmpl_ready_i}};

  // Send fill beats, holding the entry from beat 0 to beat 1
  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      beat_req[m] = entry_beat[m].valid;
    end
  end

  tsd_l2_pick #(
      .N(L2Mshrs)
  ) u_beat_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (beat_req),
      .ready_i(bus_mshr_beat_ready_i),
      .keep_i (!mshr_bus_beat_o.beat),
      .gnt_o  (beat_gnt)
  );

  always_comb begin
    mshr_bus_beat_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (beat_gnt[m]) begin
        mshr_bus_beat_o = entry_beat[m];
      end
    end
  end

  assign entry_beat_go = beat_gnt & {L2Mshrs{bus_mshr_beat_ready_i && mshr_bus_beat_o.valid}};

  // Send write beats, holding the entry from beat 0 to beat 1
  always_comb begin
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      wr_req[m] = entry_wr[m].valid;
    end
  end

  tsd_l2_pick #(
      .N(L2Mshrs)
  ) u_wr_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wr_req),
      .ready_i(mem_mshr_wr_ready_i),
      .keep_i (!mshr_mem_wr_o.beat),
      .gnt_o  (wr_gnt)
  );

  always_comb begin
    mshr_mem_wr_o = '0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (wr_gnt[m]) begin
        mshr_mem_wr_o = entry_wr[m];
      end
    end
  end

  assign entry_wr_go = wr_gnt & {L2Mshrs{mem_mshr_wr_ready_i && mshr_mem_wr_o.valid}};

endmodule
