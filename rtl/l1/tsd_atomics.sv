// L1 atomics unit

module tsd_atomics
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
  import tsd_atomics_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  tsd_cfg_t                               cfg_au_i,

  // Core port
  input  au_req_t                                cp_au_req_i,
  input  logic         [ThreadsPerCore-1:0]      cp_au_lr_passed_i,
  output au_rsp_t                                au_cp_rsp_a2_o,
  output au_replay_t   [AtomicStages-1:0]        au_cp_replay_o,

  // Tag and state pipeline
  input  logic                                   tp_au_claim_s2_i,
  input  au_op_t                                 tp_au_op_s2_i,
  input  au_lookup_t                             tp_au_lookup_s2_i,
  output au_lookup_rsp_t                         au_tp_lookup_s2_o,
  input  logic         [ThreadsPerCore-1:0]      tp_au_sc_pending_i,
  input  au_write_t                              tp_au_write_i,
  input  au_write_t                              tp_au_replay_i,
  input  au_line_t                               tp_au_evict_i,
  output au_protect_t  [ThreadsPerCore-1:0]      au_tp_protect_o,
  output au_line_t     [ThreadsPerCore-1:0]      au_tp_block_o,
  output l1_pend_wr_t  [AtomicStages-1:0]        au_tp_pend_wr_o,
  output logic                                   au_tp_rsp_next_o,
  output da_wr_t                                 au_da_wr_a2_o,
  output perf_event_t                            au_perf_a2_o,

  // MSHR file
  input  au_op_t                                 mf_au_op_i,
  output logic                                   au_mf_ready_o,
  output au_mf_result_t                          au_mf_result_a2_o,
  input  au_write_t                              mf_au_write_i,
  input  au_lr_end_t                             mf_au_lr_end_i,

  // Snoop pipeline
  input  l1_window_t   [SnoopWindow-1:0]         sp_au_window_i,
  input  au_line_t                               sp_au_inval_i,
  input  au_line_t                               sp_au_commit_i,
  input  au_line_t                               sp_au_kill_i,
  output au_protect_t  [ThreadsPerCore-1:0]      au_sp_protect_o
);

  localparam int unsigned HalfW = WordW / 2;

  typedef struct packed {
    logic                 from_mshr;
    logic [MshrW-1:0]     mshr;
    au_kind_e             kind;
    logic [ThreadW-1:0]   thread;
    logic [QueueW-1:0]    qidx;
    logic [ReqTagW-1:0]   tag;
    logic [WordAddrW-1:0] word;
    logic [WayW-1:0]      way;
    logic [ByteEnW-1:0]   be;
    logic [WordW-1:0]     old_word;
    logic                 old_poison;
    logic [RowW-1:0]      row;
    logic                 sc_ok;
    logic                 write;
    logic                 open;
    logic                 resv_ok;
  } stage_t;

  // Stage registers
  logic                 a1_valid_q;
  stage_t               a1_q;
  logic [WordW-1:0]     a1_memory_q;
  logic [WordW-1:0]     a1_operand_q;
  amo_fn_e              a1_amo_fn_q;
  logic                 a2_valid_q;
  stage_t               a2_q;
  logic [WordW-1:0]     a2_result_q;

  // Entry into A1
  au_op_t               entry_op;
  amo_fn_e              entry_amo_fn;
  logic                 entry_signed;
  logic                 entry_valid;
  logic                 entry_from_mshr;
  logic [LineAddrW-1:0] entry_line;
  logic                 entry_resv;
  logic                 entry_open_ok;
  stage_t               entry;

  // Window and reservation state
  au_opening_t [AtomicStages-1:0]   opening;
  au_done_t                         done;
  au_write_t                        done_write;
  au_protect_t [ThreadsPerCore-1:0] protect;
  // Read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  au_line_t    [ThreadsPerCore-1:0] resv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ThreadsPerCore-1:0] sc_busy;

  // Events that end reservations
  au_write_t   [2:0]                clear_writes;
  au_line_t    [1:0]                clear_losses;

  // A1 and A2
  logic [LineAddrW-1:0] a1_line;
  logic [LineAddrW-1:0] a2_line;
  logic                 a1_open;
  logic                 a2_open;
  logic                 a1_drop;
  logic                 a2_drop;
  logic                 a1_resv_ok;
  logic                 a2_fire;
  logic                 a2_resv_ok;
  logic [WordW-1:0]     a1_result;
  logic [WordW-1:0]     a2_new_word;
  logic                 a2_new_poison;
  logic [CodeW-1:0]     a2_code;

  // Find whether this cycle's events end a reservation on the line for the thread
  function automatic logic clears_now(input au_write_t [2:0] writes, input au_line_t [1:0] losses,
                                      input logic [ThreadW-1:0] thread,
                                      input logic [LineAddrW-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      hit = hit || write_clears(writes[k], thread, line);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      hit = hit || line_hits(losses[k], line);
    end
    return hit;
  endfunction

  // Take a word operation's ALU operand from its half and extend it to 64 bits
  function automatic logic [WordW-1:0] alu_operand(input logic [WordW-1:0] word,
                                                   input logic [ByteEnW-1:0] be,
                                                   input logic is_signed);
    logic [HalfW-1:0] half;
    half = be[4] ? word[WordW-1:HalfW] : word[HalfW-1:0];
    if (be == 8'hff) begin
      return word;
    end
    return {{HalfW{is_signed && half[HalfW-1]}}, half};
  endfunction

  // Find whether a snoop that this cache does not kill is in the window on the line
  function automatic logic in_snoop_window(input l1_window_t [SnoopWindow-1:0] window,
                                           input logic [LineAddrW-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < SnoopWindow; k++) begin
      if (window[k].valid && (window[k].line == line)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Gather the writes and line losses that end reservations
  assign clear_writes = {done_write, mf_au_write_i, tp_au_write_i};
  assign clear_losses = {sp_au_inval_i, tp_au_evict_i};

  // Take the pipeline's pass, else the MSHR target when the pipeline has no atomic in S2. The
  // claim comes from S2's registers, while the pass's valid is decided late in S2, so only the
  // claim steers the mux and the stage enables.
  assign au_mf_ready_o   = !tp_au_claim_s2_i;
  assign entry_from_mshr = !tp_au_claim_s2_i;
  assign entry_op        = tp_au_claim_s2_i ? tp_au_op_s2_i : mf_au_op_i;
  assign entry_valid     = entry_op.valid;
  assign entry_line      = line_of_word(entry_op.word);

  // Decide at entry what the atomic will do
  always_comb begin
    entry            = '0;
    entry.from_mshr  = entry_from_mshr;
    entry.mshr       = entry_op.mshr;
    entry.kind       = entry_op.kind;
    entry.thread     = entry_op.thread;
    entry.qidx       = entry_op.qidx;
    entry.tag        = entry_op.tag;
    entry.word       = entry_op.word;
    entry.way        = entry_op.way;
    entry.be         = entry_op.be;
    entry.old_word   = entry_op.old_word;
    entry.old_poison = entry_op.old_poison;
    entry.row        = entry_from_mshr ? '0 : entry_op.row;
    entry.sc_ok      = (entry_op.kind == AU_SC) && !entry_op.sc_fail && entry_resv;
    entry.write      = ((entry_op.kind == AU_AMO) && !entry_op.old_poison) || entry.sc_ok;
    entry.resv_ok    = (entry_op.kind == AU_LR) && !entry_op.old_poison
                    && !clears_now(clear_writes, clear_losses, entry_op.thread, entry_line);
    entry.open       = entry.resv_ok && entry_open_ok;
  end

  // Register the entry into A1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= entry_valid;
    end
  end

  // Take the ALU operands from their half and extend them on the way into A1, which has time
  // to spare, so that A1 holds only the add, the compare and the result select
  assign entry_amo_fn = (entry_op.kind == AU_SC) ? AMO_SWAP : entry_op.amo_fn;
  assign entry_signed = (entry_amo_fn == AMO_MIN) || (entry_amo_fn == AMO_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a1_q         <= '0;
      a1_memory_q  <= '0;
      a1_operand_q <= '0;
      a1_amo_fn_q  <= AMO_SWAP;
    end else if (tp_au_claim_s2_i || mf_au_op_i.valid) begin
      a1_q         <= entry;
      a1_memory_q  <= alu_operand(entry_op.old_word, entry_op.be, entry_signed);
      a1_operand_q <= alu_operand(entry_op.operand, entry_op.be, entry_signed);
      a1_amo_fn_q  <= entry_amo_fn;
    end
  end

  assign a1_line = line_of_word(a1_q.word);
  assign a2_line = line_of_word(a2_q.word);

  // Give up the window of an LR that a younger request of its thread has passed
  assign a1_open = a1_q.open && !cp_au_lr_passed_i[a1_q.thread];
  assign a2_open = a2_q.open && !cp_au_lr_passed_i[a2_q.thread];

  // Apply hazard rule 3 in A1 and A2. An SC inside its own window skips it, because the window
  // kills every snoop to the line that could commit before the SC's write lands.
  always_comb begin
    logic a1_in_window;
    logic a2_in_window;
    a1_in_window = protect[a1_q.thread].valid && (protect[a1_q.thread].line == a1_line);
    a2_in_window = protect[a2_q.thread].valid && (protect[a2_q.thread].line == a2_line);
    a1_drop = a1_valid_q && !a1_q.from_mshr && (a1_q.write || a1_q.open)
           && !((a1_q.kind == AU_SC) && a1_in_window) && in_snoop_window(sp_au_window_i, a1_line);
    a2_drop = a2_valid_q && !a2_q.from_mshr && (a2_q.write || a2_q.open)
           && !((a2_q.kind == AU_SC) && a2_in_window) && in_snoop_window(sp_au_window_i, a2_line);
  end

  // Compute in A1
  tsd_atomics_alu u_alu (
    .amo_fn_i (a1_amo_fn_q),
    .be_i     (a1_q.be),
    .memory_i (a1_memory_q),
    .operand_i(a1_operand_q),
    .result_o (a1_result)
  );

  assign a1_resv_ok = a1_q.resv_ok && !clears_now(clear_writes, clear_losses, a1_q.thread, a1_line);

  // Register A1 into A2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_valid_q <= 1'b0;
    end else begin
      a2_valid_q <= a1_valid_q && !a1_drop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a2_q        <= '0;
      a2_result_q <= '0;
    end else if (a1_valid_q) begin
      a2_q         <= a1_q;
      a2_q.resv_ok <= a1_resv_ok;
      a2_q.open    <= a1_open && a1_resv_ok;
      a2_result_q  <= a1_result;
    end
  end

  assign a2_fire    = a2_valid_q && !a2_drop;
  assign a2_resv_ok = a2_q.resv_ok && !clears_now(clear_writes, clear_losses, a2_q.thread, a2_line);

  // Merge the result into the word and re-encode it. A partial SC leaves a poisoned word poisoned.
  always_comb begin
    unique case (a2_q.be)
      8'hff:   a2_new_word = a2_result_q;
      8'hf0:   a2_new_word = {a2_result_q[HalfW-1:0], a2_q.old_word[HalfW-1:0]};
      default: a2_new_word = {a2_q.old_word[WordW-1:HalfW], a2_result_q[HalfW-1:0]};
    endcase
    a2_new_poison = a2_q.old_poison && (a2_q.be != 8'hff);
  end

  tsd_secded_enc u_enc (
    .data_i  (a2_new_word),
    .poison_i(a2_new_poison),
    .code_o  (a2_code)
  );

  // Write the row
  always_comb begin
    au_da_wr_a2_o       = '0;
    au_da_wr_a2_o.valid = a2_fire && a2_q.write && !a2_q.from_mshr;
    au_da_wr_a2_o.bank  = a2_q.word[WordSelW-1];
    au_da_wr_a2_o.set   = set_of_line(a2_line);
    au_da_wr_a2_o.way   = a2_q.way;
    au_da_wr_a2_o.row   = a2_q.row;
    au_da_wr_a2_o.row[a2_q.word[RowSelW-1:0]*CodeW+:CodeW] = a2_code;
  end

  // Hand the new word to the MSHR line buffer
  always_comb begin
    au_mf_result_a2_o        = '0;
    au_mf_result_a2_o.valid  = a2_fire && a2_q.from_mshr;
    au_mf_result_a2_o.write  = a2_q.write;
    au_mf_result_a2_o.word   = a2_q.word[WordSelW-1:0];
    au_mf_result_a2_o.data   = a2_new_word;
    au_mf_result_a2_o.poison = a2_new_poison;
  end

  // Answer the core; an SC returns 0 on success and 1 on failure
  always_comb begin
    au_cp_rsp_a2_o            = '0;
    au_cp_rsp_a2_o.valid      = a2_fire;
    au_cp_rsp_a2_o.staged     = a2_valid_q;
    au_cp_rsp_a2_o.from_mshr  = a2_q.from_mshr;
    au_cp_rsp_a2_o.idx        = a2_q.qidx;
    au_cp_rsp_a2_o.rsp.thread = a2_q.thread;
    au_cp_rsp_a2_o.rsp.tag    = a2_q.tag;
    au_cp_rsp_a2_o.rsp.data   = (a2_q.kind == AU_SC) ? WordW'(!a2_q.sc_ok) : a2_q.old_word;
    au_cp_rsp_a2_o.rsp.status = ((a2_q.kind != AU_SC) && a2_q.old_poison) ? RSP_POISON
                                                                          : RSP_OKAY;
  end

  // Send dropped passes back to their queues
  always_comb begin
    au_cp_replay_o                  = '0;
    au_cp_replay_o[StageA1].valid   = a1_drop;
    au_cp_replay_o[StageA1].thread  = a1_q.thread;
    au_cp_replay_o[StageA1].idx     = a1_q.qidx;
    au_cp_replay_o[StageA2].valid   = a2_drop;
    au_cp_replay_o[StageA2].thread  = a2_q.thread;
    au_cp_replay_o[StageA2].idx     = a2_q.qidx;
  end

  // Record the AMO, the LR binding its value and the successful SC
  always_comb begin
    au_perf_a2_o        = '0;
    au_perf_a2_o.valid  = a2_fire && (a2_q.write || ((a2_q.kind == AU_LR) && !a2_q.old_poison));
    au_perf_a2_o.kind   = (a2_q.kind == AU_AMO) ? PERF_AMO
                        : (a2_q.kind == AU_LR) ? PERF_LR : PERF_SC;
    au_perf_a2_o.src    = a2_q.from_mshr ? PERF_SRC_LBUF : PERF_SRC_ARRAY;
    au_perf_a2_o.mshr   = a2_q.mshr;
    au_perf_a2_o.thread = a2_q.thread;
    au_perf_a2_o.tag    = a2_q.tag;
    au_perf_a2_o.addr   = a2_q.word;
    au_perf_a2_o.be     = a2_q.be;
    au_perf_a2_o.rdata  = a2_q.old_word;
    au_perf_a2_o.wdata  = (a2_q.kind == AU_LR) ? '0 : a2_new_word;
  end

  // Hold the rows with a write pending in A1 and A2 (hazard rule 5)
  always_comb begin
    au_tp_pend_wr_o                = '0;
    au_tp_pend_wr_o[StageA1].valid = a1_valid_q && a1_q.write && !a1_q.from_mshr;
    au_tp_pend_wr_o[StageA1].bank  = a1_q.word[WordSelW-1];
    au_tp_pend_wr_o[StageA1].set   = set_of_line(a1_line);
    au_tp_pend_wr_o[StageA1].way   = a1_q.way;
    au_tp_pend_wr_o[StageA2].valid = a2_valid_q && a2_q.write && !a2_q.from_mshr;
    au_tp_pend_wr_o[StageA2].bank  = a2_q.word[WordSelW-1];
    au_tp_pend_wr_o[StageA2].set   = set_of_line(a2_line);
    au_tp_pend_wr_o[StageA2].way   = a2_q.way;
  end

  assign au_tp_rsp_next_o = a1_valid_q;

  // Tell the window state what is opening and what finished
  always_comb begin
    opening                        = '0;
    opening[StageA1].valid         = a1_valid_q && a1_open;
    opening[StageA1].thread        = a1_q.thread;
    opening[StageA1].line          = a1_line;
    opening[StageA1].way           = a1_q.way;
    opening[StageA2].valid         = a2_valid_q && a2_open;
    opening[StageA2].thread        = a2_q.thread;
    opening[StageA2].line          = a2_line;
    opening[StageA2].way           = a2_q.way;

    done          = '0;
    done.valid    = a2_fire;
    done.kind     = a2_q.kind;
    done.thread   = a2_q.thread;
    done.line     = a2_line;
    done.way      = a2_q.way;
    done.set_resv = (a2_q.kind == AU_LR) && a2_resv_ok;
    done.open     = a2_open && a2_resv_ok;

    done_write        = '0;
    done_write.valid  = a2_fire && (a2_q.kind != AU_LR);
    done_write.thread = a2_q.thread;
    done_write.wrote  = a2_q.write;
    done_write.line   = a2_line;
  end

  // Keep the window of a thread whose SC is on its way
  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      sc_busy[t] = tp_au_sc_pending_i[t]
                || (a1_valid_q && (a1_q.kind == AU_SC) && (a1_q.thread == ThreadW'(t)))
                || (a2_valid_q && (a2_q.kind == AU_SC) && (a2_q.thread == ThreadW'(t)));
    end
  end

  tsd_atomics_window u_window (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_au_i         (cfg_au_i),
    .cp_au_req_i      (cp_au_req_i),
    .lr_passed_i      (cp_au_lr_passed_i),
    .tp_au_write_i    (tp_au_write_i),
    .mf_au_write_i    (mf_au_write_i),
    .mf_au_lr_end_i   (mf_au_lr_end_i),
    .tp_au_evict_i    (tp_au_evict_i),
    .sp_au_inval_i    (sp_au_inval_i),
    .sp_au_commit_i   (sp_au_commit_i),
    .sp_au_kill_i     (sp_au_kill_i),
    .tp_au_replay_i   (tp_au_replay_i),
    .sc_busy_i        (sc_busy),
    .opening_i        (opening),
    .done_i           (done),
    .done_write_i     (done_write),
    .entry_thread_i   (entry_op.thread),
    .entry_line_i     (entry_line),
    .entry_open_i     (entry_valid && entry.open),
    .entry_resv_o     (entry_resv),
    .entry_open_ok_o  (entry_open_ok),
    .tp_au_lookup_s2_i(tp_au_lookup_s2_i),
    .au_tp_lookup_s2_o(au_tp_lookup_s2_o),
    .protect_o        (protect),
    .block_o          (au_tp_block_o),
    .resv_o           (resv)
  );

  assign au_tp_protect_o = protect;
  assign au_sp_protect_o = protect;

endmodule
