// Store buffer checker

module tsd_store_buffer_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  sb_write_t                            cp_sb_write_i,
  input  logic                                 coalesce_i,
  input  logic                                 alloc_found_i,
  input  logic [ThreadsPerCore-1:0]            thread_none_i,
  input  logic [SbW:0]                         free_count_i,
  input  sb_entry_t [SbEntries-1:0]            entry_i,
  input  l1_sb_done_t                          mf_sb_done_i,
  input  logic                                 tp_sb_perform_valid_s3_i,
  input  logic [SbW-1:0]                       tp_sb_perform_idx_s3_i,
  input  tp_sb_result_t                        tp_sb_result_s2_i,
  input  logic                                 tp_sb_issue_i,
  input  logic                                 tp_sb_queued_pick_i,
  input  logic [SbEntries-1:0]                 cp_sb_release_i
);

  logic [SbW:0] none_count;
  logic [SbEntries-1:0] valid_i;
  logic [SbEntries-1:0] in_mshr_i;
  logic [SbEntries-1:0] draining_i;
  logic [ThreadsPerCore-1:0][SbEntries-1:0] busy_vec_i;

  always_comb begin
    for (int unsigned i = 0; i < SbEntries; i++) begin
      valid_i[i]    = entry_i[i].valid;
      in_mshr_i[i]  = entry_i[i].valid && (entry_i[i].state == SB_MSHR);
      draining_i[i] = entry_i[i].valid && (entry_i[i].state == SB_DRAIN);
      for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
        busy_vec_i[t][i] = entry_i[i].valid && (entry_i[i].thread == ThreadW'(t))
                        && ((entry_i[i].state == SB_DRAIN) || (entry_i[i].state == SB_WAIT));
      end
    end
  end

  always_comb begin
    none_count = '0;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      none_count = none_count + (SbW + 1)'(thread_none_i[t]);
    end
  end

  default clocking @(posedge clk_i); endclocking
  default disable iff (!rst_ni);

  // Every store finds room
  a_write_room: assert property (cp_sb_write_i.valid |-> coalesce_i || alloc_found_i);

  // Every thread without an entry can still get one
  a_reachable: assert property (free_count_i >= none_count);

  // A thread has at most one drain in flight or waiting
  for (genvar t = 0; t < ThreadsPerCore; t++) begin : gen_thread
    a_one_drain: assert property ($countones(busy_vec_i[t]) <= 1);
  end

  // Completions name entries in the right state
  a_done_in_mshr: assert property (
    mf_sb_done_i.valid |-> valid_i[mf_sb_done_i.idx] && in_mshr_i[mf_sb_done_i.idx]
  );
  a_perform_draining: assert property (
    tp_sb_perform_valid_s3_i |-> valid_i[tp_sb_perform_idx_s3_i] && draining_i[tp_sb_perform_idx_s3_i]
  );
  a_result_draining: assert property (
    tp_sb_result_s2_i.valid |-> valid_i[tp_sb_result_s2_i.idx] && draining_i[tp_sb_result_s2_i.idx]
  );
  a_done_not_performed: assert property (
    !(mf_sb_done_i.valid && tp_sb_perform_valid_s3_i && (mf_sb_done_i.idx == tp_sb_perform_idx_s3_i))
  );

  // In a store cycle the queued pick of S0 is the issue, as coalescing assumes
  a_store_cycle_issue: assert property (
    cp_sb_write_i.valid |-> (tp_sb_issue_i == tp_sb_queued_pick_i)
  );

  // Only a store held for its acknowledgment is released
  for (genvar i = 0; i < SbEntries; i++) begin : gen_entry
    a_release_held: assert property (cp_sb_release_i[i] |-> valid_i[i] && entry_i[i].held);
  end

endmodule
