// L2 MSHR

module tsd_l2_mshr_entry
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0,
    parameter logic [L2MshrW-1:0] Index  = '0
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation, qualified for this entry
    input  l2_alloc_t file_entry_alloc_i,
    output l2_hold_t  entry_file_hold_o,
    output logic      entry_file_done_o,

    // Bus broadcasts
    input bus_commit_t bus_entry_commit_i,
    input bus_beat_t   bus_entry_beat_i,

    // Clean-eviction notice for the line or the victim
    input l2_notice_t file_entry_notice_i,

    // AXI read and write, responses qualified for this entry's ID
    output logic        entry_file_rd_req_o,
    input  logic        file_entry_rd_go_i,
    input  l2_rd_beat_t mem_entry_rd_i,
    output l2_wr_beat_t entry_file_wr_o,
    input  logic        file_entry_wr_go_i,
    input  l2_wr_rsp_t  mem_entry_wrsp_i,

    // BackInvalidate request
    output logic entry_file_bi_req_o,
    input  logic file_entry_bi_go_i,

    // Data array
    output logic     entry_file_data_rd_req_o,
    input  logic     file_entry_data_rd_go_i,
    input  logic     file_entry_data_rd_done_i,
    input  l2_line_t file_entry_data_rd_line_i,
    input  logic     file_entry_data_rd_fixed_i,
    output logic     entry_file_data_wr_req_o,
    output logic     entry_file_data_wr_now_o,
    output l2_line_t entry_file_data_wr_line_o,
    input  logic     file_entry_data_wr_go_i,

    // Tag write
    output l2_tag_wr_t entry_file_tag_wr_o,
    input  logic       file_entry_tag_wr_go_i,

    // Beats to the requester and completions
    output bus_beat_t entry_file_beat_o,
    input  logic      file_entry_beat_go_i,
    output bus_cmpl_t entry_file_cmpl_o,
    input  logic      file_entry_cmpl_go_i
);

  localparam logic [AxiIdW-1:0] AxiId = {BankId, Index};

  typedef struct packed {
    logic [BeatWords-1:0] poison;
    logic [BeatW-1:0]     data;
  } half_t;

  // Job
  logic                          valid_q;
  l2_mshr_kind_e                 kind_q;
  logic          [LineAddrW-1:0] line_q;
  logic          [   L2WayW-1:0] way_q;
  logic          [   TxnIdW-1:0] tid_q;
  logic          [   AgentW-1:0] src_q;
  logic          [  SrcTagW-1:0] src_tag_q;
  logic                          zero_q;
  logic                          walk_q;
  logic                          drop_q;
  logic                          refresh_q;
  l2_tag_t                       entry_q;
  logic          [ MaxCores-1:0] presence_q;

  // Progress
  logic                          rd_todo_q;
  logic                          rd_wait_q;
  logic          [          1:0] fill_count_q;
  logic                          fill_err_q;
  logic                          send_todo_q;
  logic                          send_beat_q;
  logic                          bi_todo_q;
  logic                          bi_wait_q;
  logic                          capture_q;
  logic                          capture_victim_q;
  logic          [   TxnIdW-1:0] capture_tid_q;
  logic                          vread_todo_q;
  logic                          vread_wait_q;
  logic                          wr_todo_q;
  logic                          wr_beat_q;
  logic                          wr_wait_q;
  logic                          victim_out_q;
  logic                          victim_done_q;
  logic                          awrite_todo_q;
  logic                          twrite_todo_q;
  logic                          evict_tag_q;
  logic                          cmpl_todo_q;
  logic                          cmpl_err_q;
  logic                          tag_issued_q;

  // Line buffers
  half_t                         fill_buf_q       [BeatsPerLine];
  half_t                         victim_buf_q     [BeatsPerLine];

  logic                          alloc;
  logic                          is_miss;
  logic                          is_evict;
  logic                          is_clean;
  logic                          from_victim;
  logic                          fill_full;
  logic                          own_bi_commit;
  logic                          capture_beat;
  logic                          rd_beat;
  logic                          wr_rsp;
  logic                          wr_rsp_err;
  logic                          fill_err_now;
  logic                          fill_last;
  logic                          fill_ready;
  logic                          last_due_q;
  logic                          done;
  logic          [LineAddrW-1:0] victim_line;
  logic          [LineAddrW-1:0] wr_line;
  logic                          victim_valid;
  logic                          victim_present;
  logic                          open;
  logic                          notice_line;
  logic                          notice_victim;
  logic                          bi_done;

  assign alloc = file_entry_alloc_i.valid;
  assign is_miss = (kind_q == L2_MSHR_MISS);
  assign is_evict = (kind_q == L2_MSHR_EVICT);
  assign is_clean = (kind_q == L2_MSHR_CLEAN);
  assign from_victim = is_clean || (kind_q == L2_MSHR_CBO);
  assign fill_full = (fill_count_q == 2'd2);
  assign victim_line = l2_line_of(entry_q.tag, l2_set_of(line_q), BankId);
  assign victim_valid = (is_miss && entry_q.valid) || is_evict;
  assign victim_present = file_entry_alloc_i.entry.presence != '0;
  assign open = valid_q && !tag_issued_q;
  assign own_bi_commit = valid_q && bi_wait_q && bus_entry_commit_i.valid &&
                         (bus_entry_commit_i.src == AgentW'(MemAgent)) &&
                         (bus_entry_commit_i.cmd == CMD_BACK_INVALIDATE) &&
                         (bus_entry_commit_i.src_tag == SrcTagW'(Index)) &&
                         (bus_entry_commit_i.line == victim_line);
  assign capture_beat  = valid_q && capture_q && bus_entry_beat_i.valid &&
                         (bus_entry_beat_i.tid == capture_tid_q);
  assign rd_beat = valid_q && mem_entry_rd_i.valid;
  assign wr_rsp = valid_q && mem_entry_wrsp_i.valid;
  assign wr_rsp_err = mem_entry_wrsp_i.resp[1];
  assign fill_err_now = fill_err_q || (rd_beat && mem_entry_rd_i.resp[1]);

  // The last AXI beat is taken into the array write and paired with the first bus beat in the
  // cycle it arrives, which saves a cycle of the MSHR's life
  assign fill_last = rd_beat && mem_entry_rd_i.beat && (fill_count_q == 2'd1);
  assign fill_ready = fill_full || fill_last;

  // Expect the last AXI beat in the cycle after the first, which is when the fill bypass is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_due_q <= 1'b0;
    end else begin
      last_due_q <= !alloc && rd_beat && !mem_entry_rd_i.beat && (fill_count_q == 2'd0);
    end
  end

  // Hold the job. The entry is freed in the cycle after its tag write was issued, so a lookup
  // that compared tags before that write still finds the line held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (alloc) begin
      valid_q <= 1'b1;
    end else if (done) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      kind_q    <= file_entry_alloc_i.kind;
      line_q    <= file_entry_alloc_i.line;
      way_q     <= file_entry_alloc_i.way;
      tid_q     <= file_entry_alloc_i.tid;
      src_q     <= file_entry_alloc_i.src;
      src_tag_q <= file_entry_alloc_i.src_tag;
      zero_q    <= file_entry_alloc_i.zero;
      walk_q    <= file_entry_alloc_i.walk;
      drop_q    <= file_entry_alloc_i.drop;
      refresh_q <= file_entry_alloc_i.refresh;
    end
  end

  // Follow the presence of the incoming line and of the victim. A miss keeps the two apart,
  // because one way serves both until the fill. Every other job writes back its own line's
  // entry, which takes that line's notices.
  assign notice_line   = open && file_entry_notice_i.valid && (file_entry_notice_i.line == line_q);
  assign notice_victim = open && file_entry_notice_i.valid && victim_valid &&
                         (file_entry_notice_i.line == victim_line);
  assign bi_done       = own_bi_commit && !bus_entry_commit_i.killed;

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_q    <= file_entry_alloc_i.entry;
      presence_q <= file_entry_alloc_i.presence;
    end else begin
      if (bi_done) begin
        entry_q.presence <= '0;
      end else if (notice_victim || (notice_line && !is_miss)) begin
        entry_q.presence <= entry_q.presence & ~file_entry_notice_i.clear;
      end
      if (notice_line && is_miss) begin
        presence_q <= presence_q & ~file_entry_notice_i.clear;
      end
    end
  end

  // Read the line over AXI
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_todo_q    <= 1'b0;
      rd_wait_q    <= 1'b0;
      fill_count_q  <= '0;
      fill_err_q    <= 1'b0;
    end else if (alloc) begin
      rd_todo_q <= (file_entry_alloc_i.kind == L2_MSHR_MISS) && !file_entry_alloc_i.zero;
      rd_wait_q <= 1'b0;
      fill_count_q <= ((file_entry_alloc_i.kind == L2_MSHR_MISS) && file_entry_alloc_i.zero) ?
                      2'd2 : 2'd0;
      fill_err_q <= 1'b0;
    end else begin
      if (file_entry_rd_go_i) begin
        rd_todo_q <= 1'b0;
        rd_wait_q <= 1'b1;
      end
      if (rd_beat) begin
        fill_count_q <= fill_count_q + 1'b1;
        fill_err_q   <= fill_err_now;
        if (mem_entry_rd_i.beat) begin
          rd_wait_q <= 1'b0;
        end
      end else if (capture_beat && !capture_victim_q) begin
        fill_count_q <= fill_count_q + 1'b1;
      end
    end
  end

  // Fill the line buffers
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      for (int unsigned b = 0; b < BeatsPerLine; b++) begin
        fill_buf_q[b] <= '0;
      end
    end else if (rd_beat) begin
      fill_buf_q[mem_entry_rd_i.beat] <= '{
          poison: mem_entry_rd_i.poison,
          data: mem_entry_rd_i.data
      };
    end else if (capture_beat && !capture_victim_q) begin
      fill_buf_q[bus_entry_beat_i.beat] <= '{
          poison: bus_entry_beat_i.poison,
          data: bus_entry_beat_i.data
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_beat && capture_victim_q) begin
      victim_buf_q[bus_entry_beat_i.beat] <= '{
          poison: bus_entry_beat_i.poison,
          data: bus_entry_beat_i.data
      };
    end else if (file_entry_data_rd_done_i) begin
      for (int unsigned b = 0; b < BeatsPerLine; b++) begin
        victim_buf_q[b] <= '{
            poison: file_entry_data_rd_line_i.poison[b*BeatWords+:BeatWords],
            data: file_entry_data_rd_line_i.data[b*BeatW+:BeatW]
        };
      end
    end
  end

  // Send the fill to the requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_todo_q <= 1'b0;
      send_beat_q <= 1'b0;
    end else if (alloc) begin
      send_todo_q <= (file_entry_alloc_i.kind == L2_MSHR_MISS) && !file_entry_alloc_i.zero;
      send_beat_q <= 1'b0;
    end else if (file_entry_beat_go_i) begin
      send_beat_q <= !send_beat_q;
      if (send_beat_q) begin
        send_todo_q <= 1'b0;
      end
    end
  end

  always_comb begin
    entry_file_beat_o        = '0;
    entry_file_beat_o.valid  = valid_q && send_todo_q && (fill_full || (fill_last && !send_beat_q));
    entry_file_beat_o.tid    = tid_q;
    entry_file_beat_o.beat   = send_beat_q;
    entry_file_beat_o.err    = fill_err_now;
    entry_file_beat_o.poison = fill_buf_q[send_beat_q].poison;
    entry_file_beat_o.data   = fill_buf_q[send_beat_q].data;
  end

  assign entry_file_rd_req_o = valid_q && rd_todo_q;

  // Remove the victim from every L1, then take its data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bi_todo_q        <= 1'b0;
      bi_wait_q        <= 1'b0;
      capture_q        <= 1'b0;
      capture_victim_q <= 1'b0;
      capture_tid_q    <= '0;
      vread_todo_q     <= 1'b0;
      vread_wait_q     <= 1'b0;
      victim_out_q     <= 1'b0;
    end else if (alloc) begin
      bi_todo_q        <= 1'b0;
      bi_wait_q        <= 1'b0;
      capture_q        <= 1'b0;
      capture_victim_q <= 1'b0;
      capture_tid_q    <= file_entry_alloc_i.tid;
      vread_todo_q     <= 1'b0;
      vread_wait_q     <= 1'b0;
      victim_out_q     <= 1'b1;
      unique case (file_entry_alloc_i.kind)
        L2_MSHR_MISS: begin
          bi_todo_q <= file_entry_alloc_i.entry.valid && victim_present;
          vread_todo_q <= file_entry_alloc_i.entry.valid && !victim_present &&
                          file_entry_alloc_i.entry.dirty;
          victim_out_q <= !file_entry_alloc_i.entry.valid ||
                          (!victim_present && !file_entry_alloc_i.entry.dirty);
        end
        L2_MSHR_WB: begin
          capture_q <= 1'b1;
        end
        L2_MSHR_CBO: begin
          capture_q        <= 1'b1;
          capture_victim_q <= 1'b1;
        end
        L2_MSHR_EVICT: begin
          bi_todo_q <= victim_present;
          vread_todo_q <= !victim_present && file_entry_alloc_i.entry.dirty &&
                          !file_entry_alloc_i.drop;
        end
        default: begin
          vread_todo_q <= 1'b1;
        end
      endcase
    end else begin
      if (file_entry_bi_go_i) begin
        bi_todo_q <= 1'b0;
        bi_wait_q <= 1'b1;
      end
      if (own_bi_commit) begin
        bi_wait_q <= 1'b0;
        if (bus_entry_commit_i.killed) begin
          bi_todo_q <= 1'b1;
        end else if (bus_entry_commit_i.owner) begin
          capture_q        <= 1'b1;
          capture_victim_q <= 1'b1;
          capture_tid_q    <= bus_entry_commit_i.tid;
        end else if (entry_q.dirty && !drop_q) begin
          vread_todo_q <= 1'b1;
        end else begin
          victim_out_q <= 1'b1;
        end
      end
      if (capture_beat && bus_entry_beat_i.beat) begin
        capture_q <= 1'b0;
        if (capture_victim_q) begin
          victim_out_q <= 1'b1;
        end
      end
      if (file_entry_data_rd_go_i) begin
        vread_todo_q <= 1'b0;
        vread_wait_q <= 1'b1;
      end
      if (file_entry_data_rd_done_i) begin
        vread_wait_q <= 1'b0;
        victim_out_q <= 1'b1;
      end
    end
  end

  assign entry_file_bi_req_o      = valid_q && bi_todo_q;
  assign entry_file_data_rd_req_o = valid_q && vread_todo_q;

  // Write the victim buffer over AXI
  assign wr_line                  = is_miss ? victim_line : line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_todo_q     <= 1'b0;
      wr_beat_q     <= 1'b0;
      wr_wait_q     <= 1'b0;
      victim_done_q <= 1'b0;
    end else if (alloc) begin
      wr_todo_q <= 1'b0;
      wr_beat_q <= 1'b0;
      wr_wait_q <= 1'b0;
      if (file_entry_alloc_i.kind == L2_MSHR_EVICT) begin
        victim_done_q <= !victim_present &&
                         (!file_entry_alloc_i.entry.dirty || file_entry_alloc_i.drop);
      end else begin
        victim_done_q <= (file_entry_alloc_i.kind != L2_MSHR_MISS) ||
                         !file_entry_alloc_i.entry.valid ||
                         (!file_entry_alloc_i.entry.dirty && !victim_present);
      end
    end else begin
      if ((capture_beat && capture_victim_q && bus_entry_beat_i.beat && !drop_q) ||
          file_entry_data_rd_done_i) begin
        wr_todo_q <= 1'b1;
      end
      if (capture_beat && capture_victim_q && bus_entry_beat_i.beat && drop_q) begin
        victim_done_q <= 1'b1;
      end
      if (file_entry_wr_go_i) begin
        wr_beat_q <= !wr_beat_q;
        if (wr_beat_q) begin
          wr_todo_q <= 1'b0;
          wr_wait_q <= 1'b1;
        end
      end
      if (wr_rsp) begin
        wr_wait_q <= 1'b0;
        if (is_miss || is_evict) begin
          victim_done_q <= 1'b1;
        end
      end
      if (own_bi_commit && !bus_entry_commit_i.killed && !bus_entry_commit_i.owner &&
          (!entry_q.dirty || drop_q)) begin
        victim_done_q <= 1'b1;
      end
    end
  end

  always_comb begin
    entry_file_wr_o        = '0;
    entry_file_wr_o.valid  = valid_q && wr_todo_q;
    entry_file_wr_o.id     = AxiId;
    entry_file_wr_o.line   = wr_line;
    entry_file_wr_o.beat   = wr_beat_q;
    entry_file_wr_o.poison = victim_buf_q[wr_beat_q].poison;
    entry_file_wr_o.data   = victim_buf_q[wr_beat_q].data;
  end

  // Write the line into the array once the victim has left it
  // A cleaning read that corrected words writes the corrected line back, and a CleanShared
  // writes the owner's line, because the line stays in the L2. The tag write of a clean still
  // waits for BRESP.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awrite_todo_q <= 1'b0;
      twrite_todo_q <= 1'b0;
      evict_tag_q   <= 1'b0;
    end else if (alloc) begin
      awrite_todo_q <= (file_entry_alloc_i.kind == L2_MSHR_MISS) ||
                       (file_entry_alloc_i.kind == L2_MSHR_WB);
      twrite_todo_q <= 1'b0;
      evict_tag_q   <= (file_entry_alloc_i.kind == L2_MSHR_EVICT);
    end else begin
      if (file_entry_data_rd_done_i && file_entry_data_rd_fixed_i && is_clean) begin
        awrite_todo_q <= 1'b1;
      end
      if (capture_beat && capture_victim_q && bus_entry_beat_i.beat && refresh_q) begin
        awrite_todo_q <= 1'b1;
      end
      if (file_entry_data_wr_go_i) begin
        awrite_todo_q <= 1'b0;
        if (!is_clean) begin
          twrite_todo_q <= 1'b1;
        end
      end else if (awrite_todo_q && is_miss && fill_full && fill_err_q && victim_out_q) begin
        awrite_todo_q <= 1'b0;
        twrite_todo_q <= 1'b1;
      end
      if (wr_rsp && (kind_q == L2_MSHR_CLEAN)) begin
        twrite_todo_q <= 1'b1;
      end
      if (file_entry_tag_wr_go_i) begin
        twrite_todo_q <= 1'b0;
        evict_tag_q   <= 1'b0;
      end
    end
  end

  // Ask for the array write port from registers alone, in the cycle the last beat is due, and
  // say late whether the write can go. The AXI read data then meets only the data path and the
  // write enable, and not the pick among the MSHRs. A last beat that comes later than the cycle
  // after the first is written from the buffer a cycle after it arrives.
  assign entry_file_data_wr_req_o = valid_q && awrite_todo_q &&
                                    (from_victim || (victim_out_q && !fill_err_q &&
                                                     (fill_full || last_due_q)));
  assign entry_file_data_wr_now_o = valid_q && awrite_todo_q &&
                                    (from_victim || (fill_ready && !fill_err_now && victim_out_q));

  // Choose the buffer before the fill bypass, to keep the AXI read data one mux from the array.
  // A clean or a CBO never reads over AXI, so the bypass never applies to them.
  always_comb begin
    entry_file_data_wr_line_o = '0;
    for (int unsigned b = 0; b < BeatsPerLine; b++) begin
      entry_file_data_wr_line_o.poison[b*BeatWords+:BeatWords] = from_victim ?
          victim_buf_q[b].poison : fill_buf_q[b].poison;
      entry_file_data_wr_line_o.data[b*BeatW+:BeatW] = from_victim ?
          victim_buf_q[b].data : fill_buf_q[b].data;
    end
    if (last_due_q) begin
      entry_file_data_wr_line_o.poison[BeatWords+:BeatWords] = mem_entry_rd_i.poison;
      entry_file_data_wr_line_o.data[BeatW+:BeatW]           = mem_entry_rd_i.data;
    end
  end

  // Write the tag and state
  always_comb begin
    entry_file_tag_wr_o       = '0;
    entry_file_tag_wr_o.valid = valid_q && (twrite_todo_q || (evict_tag_q && victim_done_q));
    entry_file_tag_wr_o.set   = l2_set_of(line_q);
    entry_file_tag_wr_o.way   = way_q;
    unique case (kind_q)
      L2_MSHR_MISS: begin
        entry_file_tag_wr_o.entry.tag      = l2_tag_of(line_q);
        entry_file_tag_wr_o.entry.valid    = !fill_err_q;
        entry_file_tag_wr_o.entry.dirty    = zero_q && !fill_err_q;
        entry_file_tag_wr_o.entry.presence = fill_err_q ? '0 : presence_q;
      end
      L2_MSHR_WB: begin
        entry_file_tag_wr_o.entry       = entry_q;
        entry_file_tag_wr_o.entry.dirty = 1'b1;
      end
      L2_MSHR_EVICT: begin
        entry_file_tag_wr_o.entry = '0;
      end
      default: begin
        entry_file_tag_wr_o.entry       = entry_q;
        entry_file_tag_wr_o.entry.dirty = 1'b0;
      end
    endcase
  end

  // Acknowledge written data to its requester
  // Note the tag write once issued, after which the array holds the line's presence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_issued_q <= 1'b0;
    end else if (alloc) begin
      tag_issued_q <= 1'b0;
    end else if (file_entry_tag_wr_go_i) begin
      tag_issued_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmpl_todo_q <= 1'b0;
      cmpl_err_q  <= 1'b0;
    end else if (alloc) begin
      cmpl_todo_q <= 1'b0;
      cmpl_err_q  <= 1'b0;
    end else begin
      if (file_entry_tag_wr_go_i && (kind_q == L2_MSHR_WB)) begin
        cmpl_todo_q <= 1'b1;
      end
      if (wr_rsp && (kind_q == L2_MSHR_CBO)) begin
        cmpl_todo_q <= 1'b1;
        cmpl_err_q  <= wr_rsp_err;
      end
      if (file_entry_cmpl_go_i) begin
        cmpl_todo_q <= 1'b0;
      end
    end
  end

  always_comb begin
    entry_file_cmpl_o         = '0;
    entry_file_cmpl_o.valid   = valid_q && cmpl_todo_q;
    entry_file_cmpl_o.dst     = src_q;
    entry_file_cmpl_o.src_tag = src_tag_q;
    entry_file_cmpl_o.err     = cmpl_err_q;
  end

  // Finish when nothing is left to do
  assign done = !rd_todo_q && !rd_wait_q && (!is_miss || fill_full) && !send_todo_q && !bi_todo_q &&
                !bi_wait_q && !capture_q && !vread_todo_q && !vread_wait_q && !wr_todo_q &&
                !wr_wait_q && victim_done_q && victim_out_q && !awrite_todo_q &&
                !twrite_todo_q && !evict_tag_q && !cmpl_todo_q;

  assign entry_file_done_o = valid_q && done;

  // Read data and responses come already routed to this entry
  logic unused_inputs;
  assign unused_inputs = ^{bus_entry_commit_i.shared, bus_entry_beat_i.valid, bus_entry_beat_i.err,
                           mem_entry_rd_i.id, mem_entry_wrsp_i.id,
                           bus_entry_commit_i.snarf, bus_entry_commit_i.victim_valid,
                           bus_entry_commit_i.victim_line};

  // Describe what this entry holds
  always_comb begin
    entry_file_hold_o              = '0;
    entry_file_hold_o.valid        = valid_q;
    entry_file_hold_o.line         = line_q;
    entry_file_hold_o.victim_valid = victim_valid;
    entry_file_hold_o.victim_line  = victim_line;
    entry_file_hold_o.set          = l2_set_of(line_q);
    entry_file_hold_o.way          = way_q;
    entry_file_hold_o.walk         = walk_q;
    entry_file_hold_o.open         = open;
    entry_file_hold_o.presence     = is_miss ? presence_q : entry_q.presence;
  end

endmodule
