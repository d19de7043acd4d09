// Side-port arbiter of the pipeline testbench: holds its choice until the grant

module pipe_side_mux
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  da_side_req_t [Banks-1:0]    mf_h4_side_req_i,
  output logic         [Banks-1:0]    h4_mf_side_gnt_o,
  input  da_side_req_t [Banks-1:0]    wb_h4_side_req_i,
  output logic         [Banks-1:0]    h4_wb_side_gnt_o,
  output da_side_req_t [Banks-1:0]    h4_da_side_req_o,
  input  logic         [Banks-1:0]    da_h4_side_gnt_i,
  output logic         [Banks-1:0]    h4_tp_bank_urgent_o
);

  logic [Banks-1:0] hold_q;
  logic [Banks-1:0] hold_wb_q;
  logic [Banks-1:0] pick_wb;
  int               wait_q[Banks];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    assign pick_wb[b] = hold_q[b] ? hold_wb_q[b] : wb_h4_side_req_i[b].valid;
    assign h4_da_side_req_o[b] = pick_wb[b] ? wb_h4_side_req_i[b] : mf_h4_side_req_i[b];
    assign h4_wb_side_gnt_o[b] = pick_wb[b] && da_h4_side_gnt_i[b];
    assign h4_mf_side_gnt_o[b] = !pick_wb[b] && da_h4_side_gnt_i[b];
    assign h4_tp_bank_urgent_o[b] = wait_q[b] >= 4;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[b]    <= 1'b0;
        hold_wb_q[b] <= 1'b0;
        wait_q[b]    <= 0;
      end else begin
        hold_q[b]    <= h4_da_side_req_o[b].valid && !da_h4_side_gnt_i[b];
        hold_wb_q[b] <= pick_wb[b];
        wait_q[b]    <= (h4_da_side_req_o[b].valid && !da_h4_side_gnt_i[b]) ? wait_q[b] + 1 : 0;
      end
    end
  end

endmodule
