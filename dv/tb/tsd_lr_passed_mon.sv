// Passed LR monitor

module tsd_lr_passed_mon
  import tsd_pkg::*;
  import tsd_dv_pkg::*;
  import tsd_atomics_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input au_req_t                          cp_req_i,
    input au_done_t                         done_i,
    input logic                             done_from_mshr_i,
    input logic        [       ReqTagW-1:0] done_tag_i,
    input logic        [ThreadsPerCore-1:0] window_open_i
);

  bit                 last_lr [ThreadsPerCore];
  logic [ReqTagW-1:0] last_tag[ThreadsPerCore];

  // Count LRs answered from an MSHR after a younger request of their thread, which still set
  // their reservation, and those of them that opened a window anyway
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (last_lr[thread]) begin
        last_lr[thread]  = 1'b0;
        last_tag[thread] = '0;
      end
    end else begin
      bit closes;
      closes = cp_req_i.valid && (cp_req_i.op != OP_SC) && (cp_req_i.op != OP_FENCE);
      if (done_i.valid && (done_i.kind == AU_LR) && done_from_mshr_i && done_i.set_resv) begin
        bit passed;
        passed = !(last_lr[done_i.thread] && (last_tag[done_i.thread] == done_tag_i)) ||
                 (closes && (cp_req_i.thread == done_i.thread));
        if (passed && window_open_i[done_i.thread]) lr_passed_window_count++;
        else if (passed) lr_passed_count++;
      end
      if (closes) begin
        last_lr[cp_req_i.thread]  = (cp_req_i.op == OP_LR);
        last_tag[cp_req_i.thread] = cp_req_i.tag;
      end
    end
  end

endmodule
