// AXI error log

module tsd_axi_err_log
  import tsd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Finished lines from the AXI engines
  input  logic                 axi_log_rd_err_i,
  input  logic                 axi_log_rd_decerr_i,
  input  logic [LineAddrW-1:0] axi_log_rd_line_i,
  input  logic                 axi_log_wr_err_i,
  input  logic                 axi_log_wr_decerr_i,
  input  logic [LineAddrW-1:0] axi_log_wr_line_i,

  // Holds on the engines while an event waits
  output logic log_axi_rd_hold_o,
  output logic log_axi_wr_hold_o,

  // Register block
  output err_event_t log_regs_err_o
);

  err_event_t rd_log_q;
  err_event_t wr_log_q;
  err_event_t err_out_q;
  logic       err_turn_q;
  logic       pick_rd_log;
  logic       pick_wr_log;

  // Log a read error once per line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_log_q <= '0;
    end else if (axi_log_rd_err_i || pick_rd_log) begin
      rd_log_q.valid <= axi_log_rd_err_i;
      if (axi_log_rd_err_i) begin
        rd_log_q.kind     <= axi_log_rd_decerr_i ? ERR_AXI_RD_DECERR : ERR_AXI_RD_SLVERR;
        rd_log_q.src      <= AgentW'(ErrSrcAxi);
        rd_log_q.addr     <= {axi_log_rd_line_i, {OffsetW{1'b0}}};
        rd_log_q.origin   <= ERR_ORIGIN_MEM;
        rd_log_q.syndrome <= SyndromeW'(axi_log_rd_decerr_i ? AxiRespDecerr : AxiRespSlverr);
      end
    end
  end

  // Log a write error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_log_q <= '0;
    end else if (axi_log_wr_err_i || pick_wr_log) begin
      wr_log_q.valid <= axi_log_wr_err_i;
      if (axi_log_wr_err_i) begin
        wr_log_q.kind     <= axi_log_wr_decerr_i ? ERR_AXI_WR_DECERR : ERR_AXI_WR_SLVERR;
        wr_log_q.src      <= AgentW'(ErrSrcAxi);
        wr_log_q.addr     <= {axi_log_wr_line_i, {OffsetW{1'b0}}};
        wr_log_q.origin   <= ERR_ORIGIN_MEM;
        wr_log_q.syndrome <= SyndromeW'(axi_log_wr_decerr_i ? AxiRespDecerr : AxiRespSlverr);
      end
    end
  end

  assign log_axi_rd_hold_o = rd_log_q.valid;
  assign log_axi_wr_hold_o = wr_log_q.valid;

  // Send one event a cycle, alternating when both wait
  assign pick_rd_log = rd_log_q.valid && (!wr_log_q.valid || err_turn_q);
  assign pick_wr_log = wr_log_q.valid && !pick_rd_log;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_turn_q <= 1'b0;
    end else if (rd_log_q.valid && wr_log_q.valid) begin
      err_turn_q <= !err_turn_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_out_q <= '0;
    end else begin
      err_out_q <= pick_rd_log ? rd_log_q : (pick_wr_log ? wr_log_q : '0);
    end
  end

  assign log_regs_err_o = err_out_q;

endmodule
