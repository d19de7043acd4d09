// Atomics unit checker

module tsd_atomics_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_atomics_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  tp_au_claim_s2_i,
  // Only the valid flag and the row address of the pass and the write are checked
  /* verilator lint_off UNUSEDSIGNAL */
  input  au_op_t                                tp_au_op_s2_i,
  input  logic                                  entry_valid_i,
  input  logic                                  entry_sc_ok_i,
  input  logic                                  entry_open_i,
  input  logic [ThreadW-1:0]                    entry_thread_i,
  input  logic [LineAddrW-1:0]                  entry_line_i,
  input  au_line_t    [ThreadsPerCore-1:0]      resv_i,
  input  au_opening_t [AtomicStages-1:0]        opening_i,
  input  au_protect_t [ThreadsPerCore-1:0]      protect_i,
  input  au_line_t    [ThreadsPerCore-1:0]      block_i,
  input  l1_pend_wr_t [AtomicStages-1:0]        pend_wr_i,
  input  da_wr_t                                da_wr_i,
  input  logic                                  entry_from_mshr_i,
  input  logic                                  a2_mshr_i,
  input  au_req_t                               cp_req_i,
  input  logic        [ReqTagW-1:0]             done_tag_i,
  input  logic        [ThreadsPerCore-1:0]      window_open_i,
  input  au_done_t                              done_i,
  input  au_lr_end_t                            lr_end_i,
  input  au_write_t   [2:0]                     end_writes_i,
  input  au_line_t                              sp_commit_i,
  input  logic        [ThreadsPerCore-1:0]      block_new_i,
  input  logic        [ThreadsPerCore-1:0][ThreadsPerCore-1:0] block_replay_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct packed {
    logic               valid;
    logic               lr;
    logic [ReqTagW-1:0] tag;
  } last_req_t;

  last_req_t [ThreadsPerCore-1:0] last_req_q;
  logic                           req_closes;

  logic [ThreadsPerCore-1:0] opening_thread;

  au_line_t [ThreadsPerCore-1:0] last_lr_q;

  always_comb begin
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      opening_thread[t] = 1'b0;
      for (int unsigned s = 0; s < AtomicStages; s++) begin
        if (opening_i[s].valid && (opening_i[s].thread == ThreadW'(t))) begin
          opening_thread[t] = 1'b1;
        end
      end
    end
  end

  // Remember each thread's last accepted request other than an SC or a fence
  assign req_closes = cp_req_i.valid && (cp_req_i.op != OP_SC) && (cp_req_i.op != OP_FENCE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_req_q <= '0;
    end else if (req_closes) begin
      last_req_q[cp_req_i.thread].valid <= 1'b1;
      last_req_q[cp_req_i.thread].lr    <= (cp_req_i.op == OP_LR);
      last_req_q[cp_req_i.thread].tag   <= cp_req_i.tag;
    end
  end

  // Remember the line of each thread's last LR, however it ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_lr_q <= '0;
    end else begin
      if (lr_end_i.valid) begin
        last_lr_q[lr_end_i.thread].valid <= 1'b1;
        last_lr_q[lr_end_i.thread].line  <= lr_end_i.line;
      end
      if (done_i.valid && (done_i.kind == AU_LR)) begin
        last_lr_q[done_i.thread].valid <= 1'b1;
        last_lr_q[done_i.thread].line  <= done_i.line;
      end
    end
  end

  // Find whether a request of the thread ended on the line this cycle
  function automatic logic request_ends(input au_write_t [2:0] writes,
                                        input logic [ThreadW-1:0] thread,
                                        input logic [LineAddrW-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int unsigned k = 0; k < 3; k++) begin
      hit = hit || (writes[k].valid && (writes[k].thread == thread) && (writes[k].line == line));
    end
    return hit;
  endfunction

  // Rule 5 holds the row in every way, so the way is not compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic same_row(input l1_pend_wr_t pend,
                                    input logic [WordAddrW-1:0] word);
    return pend.valid && (pend.bank == word[WordSelW-1])
        && (pend.set == word[WordSelW+:IndexW]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // The pipeline hands over an atomic only in a cycle it claimed
  a_claim: assert property (tp_au_op_s2_i.valid |-> tp_au_claim_s2_i);

  // An SC succeeds only with its thread's reservation on its line
  a_sc_resv: assert property (entry_valid_i && entry_sc_ok_i
                              |-> resv_i[entry_thread_i].valid
                                  && (resv_i[entry_thread_i].line == entry_line_i));

  // A new window never opens on a blocked line, nor for a thread with a block
  a_block_new_window: assert property (entry_valid_i && entry_open_i
                                       |-> !block_i[entry_thread_i].valid);

  for (genvar u = 0; u < ThreadsPerCore; u++) begin : gen_block
    a_block_line: assert property (entry_valid_i && entry_open_i
                                   |-> !(block_i[u].valid && (block_i[u].line == entry_line_i)));

    // A block belongs to the window that caused it
    a_block_owner: assert property (block_i[u].valid && protect_i[u].valid
                                    |-> (block_i[u].line == protect_i[u].line));

    // Another agent's commit on the line ends the block in the next cycle
    a_block_commit: assert property (block_i[u].valid && sp_commit_i.valid
                                     && (sp_commit_i.line == block_i[u].line) && !block_new_i[u]
                                     |=> !block_i[u].valid);

    // The end of a replayed request drops its thread from the block in the next cycle
    for (genvar w = 0; w < ThreadsPerCore; w++) begin : gen_replay
      a_block_replay_end: assert property (block_i[u].valid && block_replay_i[u][w]
                                           && request_ends(end_writes_i, ThreadW'(w),
                                                           block_i[u].line)
                                           && !block_new_i[u]
                                           |=> !block_replay_i[u][w]);
    end
  end

  // An MSHR target is never dropped: it answers from A2 two cycles after it enters, which the
  // MSHR waits for before it serves the next target
  a_mshr_answers: assert property (entry_valid_i && entry_from_mshr_i |-> ##2 a2_mshr_i);

  // One window per thread, and at most one window on a line
  a_one_opening: assert property (!(opening_i[StageA1].valid && opening_i[StageA2].valid
                                    && (opening_i[StageA1].thread == opening_i[StageA2].thread)));

  for (genvar t = 0; t < ThreadsPerCore; t++) begin : gen_window
    // A window opens only for the thread's last request other than an SC or a fence, so no
    // younger request has been accepted since its LR. The unit bench hands atomics over without
    // the core port, so the check starts at the thread's first accepted request.
    a_window_youngest: assert property (window_open_i[t] && last_req_q[t].valid
                                        |-> last_req_q[t].lr && (last_req_q[t].tag == done_tag_i)
                                            && !(req_closes && (cp_req_i.thread == ThreadW'(t))));

    a_window_resv: assert property (protect_i[t].valid && !opening_thread[t]
                                    |-> resv_i[t].valid && (resv_i[t].line == protect_i[t].line));

    // A thread's reservation is on the line of its last LR or is gone
    a_resv_last_lr: assert property (resv_i[t].valid
                                     |-> last_lr_q[t].valid
                                         && (resv_i[t].line == last_lr_q[t].line));

    for (genvar u = t + 1; u < ThreadsPerCore; u++) begin : gen_pair
      a_window_line: assert property (!(protect_i[t].valid && protect_i[u].valid
                                        && (protect_i[t].line == protect_i[u].line)));
    end
  end

  // No pass reaches S2 on a row with an atomic write pending (hazard rule 5)
  a_row_hold: assert property (tp_au_op_s2_i.valid
                               |-> !same_row(pend_wr_i[StageA1], tp_au_op_s2_i.word)
                                   && !same_row(pend_wr_i[StageA2], tp_au_op_s2_i.word));

  // The row write lands only on a row published as pending in both earlier cycles
  a_row_published: assert property (da_wr_i.valid
                                    |-> $past(pend_wr_i[StageA1].valid)
                                        && ($past(pend_wr_i[StageA1].bank) == da_wr_i.bank)
                                        && ($past(pend_wr_i[StageA1].set) == da_wr_i.set)
                                        && ($past(pend_wr_i[StageA1].way) == da_wr_i.way));

endmodule
