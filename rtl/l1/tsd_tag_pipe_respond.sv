// Tag pipeline S3 row write and response

module tsd_tag_pipe_respond
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_pipe_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Decision and data of the pass in S2
  // The pass kind and valid flag are carried by the decision
  /* verilator lint_off UNUSEDSIGNAL */
  input  tp_pass_t                 s2_pass_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic     [WayW-1:0]      s2_hit_way_i,
  input  logic                     s2_respond_i,
  input  logic                     s2_perform_i,
  input  logic                     s2_scrub_i,
  input  logic     [WordW-1:0]     s2_load_data_i,
  input  logic     [ByteEnW-1:0]   s2_fwd_bytes_i,
  // The word is taken from the decision, which has forwarded store bytes over it
  /* verilator lint_off UNUSEDSIGNAL */
  input  da_out_t                  da_tp_out_s2_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Row write, response, store performed
  output da_wr_t                   tp_da_wr_s3_o,
  output tp_cp_rsp_t               tp_cp_rsp_s3_o,
  output logic                     tp_sb_perform_valid_s3_o,
  output logic     [SbW-1:0]       tp_sb_perform_idx_s3_o,
  output tp_s3_t                   s3_o,

  // Perform events and error log
  output perf_event_t [1:0]        tp_perf_o,
  output err_event_t               tp_regs_err_o
);

  tp_s3_t             s3_q;
  logic [ByteEnW-1:0] s3_merge_be;
  logic [WordW-1:0]   s3_merged;
  logic [CodeW-1:0]   s3_code;

  // Register S2 into S3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q.rsp_valid <= s2_respond_i;
      s3_q.wr_valid  <= s2_perform_i || s2_scrub_i;
      s3_q.store     <= s2_perform_i;
      if (s2_respond_i || s2_perform_i) begin
        s3_q.rsp.thread    <= s2_pass_i.thread;
        s3_q.rsp.tag       <= s2_pass_i.tag;
        s3_q.rsp.data      <= s2_load_data_i;
        s3_q.rsp.status    <= (da_tp_out_s2_i.uncorrectable
                               && ((s2_fwd_bytes_i & s2_pass_i.be) != s2_pass_i.be))
                              ? RSP_POISON : RSP_OKAY;
        s3_q.qidx          <= s2_pass_i.qidx;
        s3_q.word          <= s2_pass_i.word;
        s3_q.be            <= s2_pass_i.be;
        s3_q.corrected     <= da_tp_out_s2_i.corrected;
        s3_q.uncorrectable <= da_tp_out_s2_i.uncorrectable;
        s3_q.syndrome      <= da_tp_out_s2_i.syndrome;
        s3_q.wr_way        <= s2_hit_way_i;
        s3_q.row           <= da_tp_out_s2_i.row;
        s3_q.old_word      <= da_tp_out_s2_i.word;
        s3_q.old_poison    <= da_tp_out_s2_i.uncorrectable;
        s3_q.store_data    <= s2_pass_i.data;
        s3_q.sbidx         <= s2_pass_i.sbidx;
        s3_q.thread        <= s2_pass_i.thread;
        s3_q.forwarded     <= (s2_fwd_bytes_i & s2_pass_i.be) != '0;
      end
    end
  end

  // Merge the store bytes and re-encode the word; a scrub keeps the corrected word as it is
  assign s3_merge_be = s3_q.store ? s3_q.be : '0;

  always_comb begin
    s3_merged = s3_q.old_word;
    for (int unsigned b = 0; b < ByteEnW; b++) begin
      if (s3_merge_be[b]) begin
        s3_merged[8*b+:8] = s3_q.store_data[8*b+:8];
      end
    end
  end

  tsd_secded_enc u_enc (
    .data_i  (s3_merged),
    .poison_i(s3_q.old_poison && (s3_merge_be != '1)),
    .code_o  (s3_code)
  );

  // Write the merged row and answer the core
  always_comb begin
    tp_da_wr_s3_o       = '0;
    tp_da_wr_s3_o.valid = s3_q.wr_valid;
    tp_da_wr_s3_o.bank  = bank_of_word(s3_q.word);
    tp_da_wr_s3_o.set   = set_of_word(s3_q.word);
    tp_da_wr_s3_o.way   = s3_q.wr_way;
    tp_da_wr_s3_o.row   = s3_q.row;
    tp_da_wr_s3_o.row[s3_q.word[RowSelW-1:0]*CodeW+:CodeW] = s3_code;

    tp_cp_rsp_s3_o.valid = s3_q.rsp_valid;
    tp_cp_rsp_s3_o.idx   = s3_q.qidx;
    tp_cp_rsp_s3_o.rsp   = s3_q.rsp;

    tp_sb_perform_valid_s3_o = s3_q.store;
    tp_sb_perform_idx_s3_o   = s3_q.sbidx;
  end

  // Record the bound load and the performed store
  always_comb begin
    tp_perf_o          = '0;
    tp_perf_o[0].valid = s3_q.rsp_valid;
    tp_perf_o[0].kind  = PERF_LOAD;
    tp_perf_o[0].src   = s3_q.forwarded ? PERF_SRC_FORWARD : PERF_SRC_ARRAY;
    tp_perf_o[0].thread = s3_q.rsp.thread;
    tp_perf_o[0].tag   = s3_q.rsp.tag;
    tp_perf_o[0].addr  = s3_q.word;
    tp_perf_o[0].be    = s3_q.be;
    tp_perf_o[0].rdata = s3_q.rsp.data;
    tp_perf_o[1].valid = s3_q.store;
    tp_perf_o[1].kind  = PERF_STORE;
    tp_perf_o[1].thread = s3_q.thread;
    tp_perf_o[1].addr  = s3_q.word;
    tp_perf_o[1].be    = s3_q.be;
    tp_perf_o[1].wdata = s3_q.store_data;
  end

  // Log array errors seen by loads and by stores that merge into the row
  always_comb begin
    tp_regs_err_o          = '0;
    tp_regs_err_o.valid    = (s3_q.rsp_valid || s3_q.store)
                          && (s3_q.corrected || s3_q.uncorrectable);
    tp_regs_err_o.kind     = s3_q.uncorrectable ? ERR_ECC_UNCORR : ERR_ECC_CORR;
    tp_regs_err_o.src      = AgentId;
    tp_regs_err_o.addr     = {s3_q.word, 3'b000};
    tp_regs_err_o.origin   = ERR_ORIGIN_PIPE;
    tp_regs_err_o.syndrome = s3_q.syndrome;
  end

  assign s3_o = s3_q;

endmodule
