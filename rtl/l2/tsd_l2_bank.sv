// L2 bank

module tsd_l2_bank
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Bus agent
    input  bus_snoop_t  bus_bank_snoop_i,
    output bus_sresp_t  bank_bus_sresp_o,
    input  bus_commit_t bus_bank_commit_i,
    output bus_req_t    bank_bus_req_o,
    input  logic        bus_bank_req_ready_i,
    output bus_beat_t   bank_bus_beat_o,
    input  logic        bus_bank_beat_ready_i,
    input  bus_beat_t   bus_bank_beat_i,
    output bus_cmpl_t   bank_bus_cmpl_o,
    input  logic        bus_bank_cmpl_ready_i,

    // AXI reads and writes of this bank's IDs
    output l2_rd_req_t  bank_mem_rd_o,
    input  logic        mem_bank_rd_ready_i,
    input  l2_rd_beat_t mem_bank_rd_i,
    output l2_wr_beat_t bank_mem_wr_o,
    input  logic        mem_bank_wr_ready_i,
    input  l2_wr_rsp_t  mem_bank_wrsp_i,

    // Error log
    output err_event_t bank_regs_err_o,

    // Error injection and maintenance
    input  inj_ctrl_t  regs_bank_inj_i,
    output inj_done_t  bank_regs_inj_done_o,
    input  maint_req_t regs_bank_maint_i,
    output logic       bank_regs_maint_done_o,

    // Reset sweep
    output logic bank_top_sweep_o
);

  localparam logic [AgentW-1:0] ErrSrc = AgentW'(ErrSrcL2Base + BankId);

  typedef struct packed {
    logic                 valid;
    logic                 hit;
    logic [L2MshrW-1:0]   mshr;
    logic [L2SetW-1:0]    set;
    logic [L2WayW-1:0]    way;
    logic [LineAddrW-1:0] line;
  } read_dst_t;

  typedef struct packed {
    logic                 valid;
    logic [L2SetW-1:0]    set;
    logic [L2WayW-1:0]    way;
    logic [LineAddrW-1:0] line;
    l2_line_t             data;
  } scrub_t;

  // Tags and lookup
  logic                                          tags_rd_en;
  logic            [     L2SetW-1:0]             tags_rd_set;
  l2_row_t                                       tags_row;
  logic                                          sweep;
  l2_tag_wr_t                                    tag_wr_q;
  logic            [     L2Ways-1:0]             tag_wr_ways_q;
  l2_tag_wr_t                                    lookup_tag_wr;
  logic                                          lookup_tag_busy;
  l2_notice_t                                    mshr_notice;
  l2_hold_t        [    L2Mshrs-1:0]             mshr_hold;
  logic            [      L2MshrW:0]             mshr_free;
  l2_alloc_t                                     alloc;
  logic            [       L2HitW:0]             hitq_count;
  logic                                          hitq_reserve;
  l2_hit_resolve_t                               hitq_resolve;
  l2_data_rd_t                                   lookup_data_rd;

  // Maintenance walk
  logic                                          walk_slot_busy;
  l2_walk_pass_t                                 walk_pass;
  maint_op_e                                     walk_op;
  l2_walk_pass_t                                 walk_retry;
  logic                                          walk_busy;

  // MSHR side ports
  l2_data_rd_t                                   mshr_data_rd;
  logic                                          mshr_data_rd_go;
  l2_data_rd_t                                   mshr_data_wr;
  l2_line_t                                      mshr_data_wr_line;
  logic                                          mshr_data_wr_go;
  l2_tag_wr_t                                    mshr_tag_wr;
  logic                                          mshr_tag_wr_go;
  bus_beat_t                                     mshr_beat;
  logic                                          mshr_beat_ready;

  // Data array read path
  l2_data_rd_t                                   data_rd;
  read_dst_t                                     read_three_q;
  read_dst_t                                     read_four_q;
  logic            [L2LineWords-1:0][ CodeW-1:0] code_three;
  logic            [L2LineWords-1:0][ CodeW-1:0] code_four_q;
  l2_line_t                                      line_four;
  logic            [L2LineWords-1:0]             corrected_four;
  logic            [L2LineWords-1:0]             uncorrectable_four;
  logic                                          data_wr_ready;
  logic                                          data_wr_load;
  logic            [     L2SetW-1:0]             data_wr_set_in;
  logic            [     L2WayW-1:0]             data_wr_way_in;
  l2_line_t                                      data_wr_line;
  scrub_t                                        scrub_q;
  logic                                          scrub_go;
  logic                                          scrub_held;
  logic                                          data_wr_busy;
  logic                                          data_wr_fire;
  logic                                          data_wr_flipped;
  logic            [     L2SetW-1:0]             data_wr_set;
  logic            [     L2WayW-1:0]             data_wr_way;

  // Beats
  bus_beat_t                                     hitq_beat;
  logic                                          hitq_beat_ready;
  logic            [            1:0]             beat_gnt;

  // Errors
  err_event_t                                    err_q;
  logic            [L2LineWords-1:0]             err_words;
  logic            [   WordSelW-1:0]             err_word;
  logic            [L2LineWords-1:0][CheckW-1:0] syndrome_four;

  // Injection
  logic                                          inj_fired_q;
  logic                                          inj_flip;
  logic            [L2LineWords-1:0][ CodeW-1:0] wr_flip;
  inj_done_t                                     inj_done_q;

  // ---------------------------------------------------------------------------------------------
  // Tags, lookup and MSHRs

  tsd_l2_tags u_tags (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_tags_rd_en_i (tags_rd_en),
      .lookup_tags_rd_set_i(tags_rd_set),
      .tags_lookup_row_o   (tags_row),
      .bank_tags_wr_i      (tag_wr_q),
      .bank_tags_wr_ways_i (tag_wr_ways_q),
      .tags_bank_sweep_o   (sweep)
  );

  assign bank_top_sweep_o = sweep;

  tsd_l2_lookup #(
      .BankId(BankId)
  ) u_lookup (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .bus_lookup_snoop_i   (bus_bank_snoop_i),
      .lookup_bus_sresp_o   (bank_bus_sresp_o),
      .bus_lookup_commit_i  (bus_bank_commit_i),
      .lookup_tags_rd_en_o  (tags_rd_en),
      .lookup_tags_rd_set_o (tags_rd_set),
      .tags_lookup_row_i    (tags_row),
      .bank_lookup_tag_wr_i (tag_wr_q),
      .tags_lookup_sweep_i  (sweep),
      .mshr_lookup_hold_i   (mshr_hold),
      .mshr_lookup_free_i   (mshr_free),
      .lookup_mshr_alloc_o  (alloc),
      .hitq_lookup_count_i  (hitq_count),
      .lookup_hitq_reserve_o(hitq_reserve),
      .lookup_hitq_resolve_o(hitq_resolve),
      .lookup_data_rd_o     (lookup_data_rd),
      .lookup_tag_wr_o      (lookup_tag_wr),
      .lookup_tag_port_busy_o(lookup_tag_busy),
      .lookup_mshr_notice_o (mshr_notice),
      .lookup_walk_slot_busy_o(walk_slot_busy),
      .walk_lookup_pass_i   (walk_pass),
      .walk_lookup_op_i     (walk_op),
      .lookup_walk_retry_o  (walk_retry),
      .lookup_walk_busy_o   (walk_busy)
  );

  tsd_l2_walk u_walk (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .regs_walk_maint_i      (regs_bank_maint_i),
      .walk_regs_done_o       (bank_regs_maint_done_o),
      .lookup_walk_slot_busy_i(walk_slot_busy),
      .tags_walk_sweep_i      (sweep),
      .walk_lookup_pass_o     (walk_pass),
      .walk_lookup_op_o       (walk_op),
      .lookup_walk_retry_i    (walk_retry),
      .lookup_walk_busy_i     (walk_busy),
      .mshr_walk_hold_i       (mshr_hold)
  );

  tsd_l2_mshr #(
      .BankId(BankId)
  ) u_mshr (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lookup_mshr_alloc_i  (alloc),
      .mshr_lookup_hold_o   (mshr_hold),
      .mshr_lookup_free_o   (mshr_free),
      .lookup_mshr_notice_i (mshr_notice),
      .bus_mshr_commit_i    (bus_bank_commit_i),
      .bus_mshr_beat_i      (bus_bank_beat_i),
      .mshr_bus_req_o       (bank_bus_req_o),
      .bus_mshr_req_ready_i (bus_bank_req_ready_i),
      .mshr_bus_beat_o      (mshr_beat),
      .bus_mshr_beat_ready_i(mshr_beat_ready),
      .mshr_bus_cmpl_o      (bank_bus_cmpl_o),
      .bus_mshr_cmpl_ready_i(bus_bank_cmpl_ready_i),
      .mshr_mem_rd_o        (bank_mem_rd_o),
      .mem_mshr_rd_ready_i  (mem_bank_rd_ready_i),
      .mem_mshr_rd_i        (mem_bank_rd_i),
      .mshr_mem_wr_o        (bank_mem_wr_o),
      .mem_mshr_wr_ready_i  (mem_bank_wr_ready_i),
      .mem_mshr_wrsp_i      (mem_bank_wrsp_i),
      .mshr_data_rd_o       (mshr_data_rd),
      .data_mshr_rd_go_i    (mshr_data_rd_go),
      .data_mshr_rd_done_i  (read_four_q.valid && !read_four_q.hit),
      .data_mshr_rd_index_i (read_four_q.mshr),
      .data_mshr_rd_line_i  (line_four),
      .data_mshr_rd_fixed_i ((corrected_four != '0) && (uncorrectable_four == '0)),
      .mshr_data_wr_o       (mshr_data_wr),
      .mshr_data_wr_line_o  (mshr_data_wr_line),
      .data_mshr_wr_go_i    (mshr_data_wr_go),
      .mshr_tag_wr_o        (mshr_tag_wr),
      .tag_mshr_wr_go_i     (mshr_tag_wr_go)
  );

  // Write tags: the commit's state change first, MSHR writes in other cycles. An MSHR's tag
  // waits until its line leaves the array's write stage, at the latest in the same cycle, so
  // no lookup reads the data before it is written.
  assign mshr_tag_wr_go = mshr_tag_wr.valid && !lookup_tag_wr.valid && !lookup_tag_busy &&
                          (!data_wr_busy || data_wr_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_q      <= '0;
      tag_wr_ways_q <= '0;
    end else begin
      tag_wr_q      <= '0;
      tag_wr_ways_q <= '0;
      if (lookup_tag_wr.valid) begin
        tag_wr_q                           <= lookup_tag_wr;
        tag_wr_ways_q[lookup_tag_wr.way]   <= 1'b1;
      end else if (mshr_tag_wr_go) begin
        tag_wr_q                           <= mshr_tag_wr;
        tag_wr_ways_q[mshr_tag_wr.way]     <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Data array

  // Read a hit at T+2 first, an MSHR's line in other cycles
  assign mshr_data_rd_go = mshr_data_rd.valid && !lookup_data_rd.valid;
  assign data_rd = lookup_data_rd.valid ? lookup_data_rd : mshr_data_rd;

  // Write a line unless its way is being read in the same cycle. A waiting scrub holds the port
  // even in the cycle it is dropped, so that the line select waits for no MSHR compare.
  assign mshr_data_wr_go = mshr_data_wr.valid && data_wr_ready && !scrub_q.valid;
  assign data_wr_load    = scrub_go || mshr_data_wr_go;
  assign data_wr_set_in  = scrub_q.valid ? scrub_q.set : mshr_data_wr.set;
  assign data_wr_way_in  = scrub_q.valid ? scrub_q.way : mshr_data_wr.way;
  assign data_wr_line    = scrub_q.valid ? scrub_q.data : mshr_data_wr_line;


  tsd_l2_data u_data (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .bank_data_rd_en_i     (data_rd.valid),
      .bank_data_rd_set_i    (data_rd.set),
      .bank_data_rd_way_i    (data_rd.way),
      .data_bank_rd_code_o   (code_three),
      .bank_data_wr_load_i   (data_wr_load),
      .data_bank_wr_ready_o  (data_wr_ready),
      .data_bank_wr_busy_o   (data_wr_busy),
      .data_bank_wr_fire_o   (data_wr_fire),
      .data_bank_wr_flipped_o(data_wr_flipped),
      .data_bank_wr_set_o    (data_wr_set),
      .data_bank_wr_way_o    (data_wr_way),
      .bank_data_wr_set_i    (data_wr_set_in),
      .bank_data_wr_way_i    (data_wr_way_in),
      .bank_data_wr_line_i   (data_wr_line),
      .bank_data_wr_flip_i   (wr_flip)
  );

  // Carry the destination beside the read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_three_q <= '0;
      read_four_q  <= '0;
    end else begin
      read_three_q <= '{
          valid: data_rd.valid,
          hit: data_rd.hit,
          mshr: data_rd.mshr,
          set: data_rd.set,
          way: data_rd.way,
          line: data_rd.line
      };
      read_four_q <= read_three_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_three_q.valid) begin
      code_four_q <= code_three;
    end
  end

  // Correct every word, flagging an uncorrectable one as poison
  for (genvar i = 0; i < L2LineWords; i++) begin : gen_decode

    tsd_secded_dec u_decode (
        .code_i         (code_four_q[i]),
        .data_o         (line_four.data[i*WordW+:WordW]),
        .corrected_o    (corrected_four[i]),
        .uncorrectable_o(uncorrectable_four[i]),
        .syndrome_o     (syndrome_four[i])
    );
  end

  assign line_four.poison = uncorrectable_four;

  // The write port needs only the set and way of the MSHR's request
  logic unused_wr_fields;
  assign unused_wr_fields = ^{mshr_data_wr.hit, mshr_data_wr.mshr, mshr_data_wr.line};

  // Write a corrected line back when the hit that found the error keeps it in the L2. The
  // scrub goes ahead of MSHR writes, and is dropped if an MSHR takes the line or its way
  // meanwhile, because that MSHR's own write carries newer data.
  always_comb begin
    scrub_held = 1'b0;
    for (int unsigned m = 0; m < L2Mshrs; m++) begin
      if (mshr_hold[m].valid && ((mshr_hold[m].line == scrub_q.line) ||
                                 (mshr_hold[m].victim_valid &&
                                  (mshr_hold[m].victim_line == scrub_q.line)) ||
                                 ((mshr_hold[m].set == scrub_q.set) &&
                                  (mshr_hold[m].way == scrub_q.way)))) begin
        scrub_held = 1'b1;
      end
    end
  end

  assign scrub_go = scrub_q.valid && !scrub_held && data_wr_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_q <= '0;
    end else if (hitq_resolve.valid && (corrected_four != '0) && (uncorrectable_four == '0) &&
                 !scrub_q.valid) begin
      scrub_q <= '{
          valid: 1'b1,
          set: read_four_q.set,
          way: read_four_q.way,
          line: read_four_q.line,
          data: line_four
      };
    end else if (scrub_go || scrub_held) begin
      scrub_q.valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Hit queue and beats

  tsd_l2_hitq u_hitq (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .lookup_hitq_reserve_i(hitq_reserve),
      .lookup_hitq_resolve_i(hitq_resolve),
      .data_hitq_line_i     (line_four),
      .hitq_lookup_count_o  (hitq_count),
      .hitq_bus_beat_o      (hitq_beat),
      .bus_hitq_beat_ready_i(hitq_beat_ready)
  );

  // Pick hit data or a fill, holding the source for both beats
  tsd_l2_pick #(
      .N(2)
  ) u_beat_pick (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  ({mshr_beat.valid, hitq_beat.valid}),
      .ready_i(bus_bank_beat_ready_i),
      .keep_i (!bank_bus_beat_o.beat),
      .gnt_o  (beat_gnt)
  );

  assign bank_bus_beat_o = beat_gnt[1] ? mshr_beat : (beat_gnt[0] ? hitq_beat : '0);
  assign hitq_beat_ready = beat_gnt[0] && bus_bank_beat_ready_i;
  assign mshr_beat_ready = beat_gnt[1] && bus_bank_beat_ready_i;

  // ---------------------------------------------------------------------------------------------
  // Error log

  // Report one event per read: the lowest uncorrectable word, else the lowest corrected one
  assign err_words = (uncorrectable_four != '0) ? uncorrectable_four : corrected_four;

  always_comb begin
    err_word = '0;
    for (int i = L2LineWords - 1; i >= 0; i--) begin
      if (err_words[i]) begin
        err_word = WordSelW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= '0;
      if (read_four_q.valid && (err_words != '0)) begin
        err_q.valid    <= 1'b1;
        err_q.kind     <= (uncorrectable_four != '0) ? ERR_ECC_UNCORR : ERR_ECC_CORR;
        err_q.src      <= ErrSrc;
        err_q.addr     <= {read_four_q.line, err_word, 3'b000};
        err_q.origin   <= read_four_q.hit ? ERR_ORIGIN_PIPE : ERR_ORIGIN_COPY;
        err_q.syndrome <= syndrome_four[err_word];
      end
    end
  end

  assign bank_regs_err_o = err_q;

  // ---------------------------------------------------------------------------------------------
  // Error injection

  // Flip the armed word of the next line loaded for an array write, once per arming; the done
  // pulse follows the macro write. The flip is offered in every armed cycle, because the write
  // stage takes it only with a line and the load decision comes late.
  assign inj_flip = regs_bank_inj_i.arm && !inj_fired_q && data_wr_load;

  always_comb begin
    wr_flip = '0;
    if (regs_bank_inj_i.arm && !inj_fired_q) begin
      wr_flip[regs_bank_inj_i.word] = regs_bank_inj_i.flip;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_fired_q <= 1'b0;
      inj_done_q  <= '0;
    end else begin
      if (!regs_bank_inj_i.arm) begin
        inj_fired_q <= 1'b0;
      end else if (inj_flip) begin
        inj_fired_q <= 1'b1;
      end
      inj_done_q.valid <= data_wr_fire && data_wr_flipped;
      if (data_wr_fire && data_wr_flipped) begin
        inj_done_q.set <= InjSetW'(data_wr_set);
        inj_done_q.way <= InjWayW'(data_wr_way);
      end
    end
  end

  assign bank_regs_inj_done_o = inj_done_q;

endmodule
