// Error log checker

module tsd_err_log_chk
  import tsd_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,
  input err_event_t          err_log_event_i,
  input logic                regs_log_clear_valid_i,
  input logic                regs_log_clear_overflow_i,
  input logic                regs_log_clear_corrected_i,
  input logic                regs_log_clear_uncorrectable_i,
  input logic                valid_q,
  input logic                overflow_q,
  input logic [15:0]         corrected_q,
  input logic [15:0]         uncorrectable_q,
  input logic [PaddrW-1:0]   addr_q
);

  logic event_corrected;
  logic event_other;

  assign event_corrected = err_log_event_i.valid && (err_log_event_i.kind == ERR_ECC_CORR);
  assign event_other     = err_log_event_i.valid && (err_log_event_i.kind != ERR_ECC_CORR);

  // Count every event of its class until the count saturates
  a_corrected_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !regs_log_clear_corrected_i |=>
      corrected_q == (($past(corrected_q) == '1) ? '1
                                                 : $past(corrected_q) + 16'($past(event_corrected))))
  else $error("tsd_err_log_chk: corrected count %0d after %0d", corrected_q, $past(corrected_q));

  a_uncorrectable_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !regs_log_clear_uncorrectable_i |=>
      uncorrectable_q == (($past(uncorrectable_q) == '1) ? '1
                                                         : $past(uncorrectable_q)
                                                           + 16'($past(event_other))))
  else $error("tsd_err_log_chk: uncorrectable count %0d after %0d", uncorrectable_q,
              $past(uncorrectable_q));

  // A clear keeps only the event of its own cycle
  a_corrected_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_log_clear_corrected_i |=> corrected_q == 16'($past(event_corrected)))
  else $error("tsd_err_log_chk: corrected count %0d after a clear", corrected_q);

  // The capture is held until software rearms it
  a_capture_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q && !regs_log_clear_valid_i |=> valid_q && $stable(addr_q))
  else $error("tsd_err_log_chk: capture changed without a rearm");

  // Overflow only from an event that finds the capture full, or one that reports a loss
  a_overflow_cause : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !overflow_q ##1 overflow_q |->
      $past(err_log_event_i.valid && ((valid_q && !regs_log_clear_valid_i)
                                      || err_log_event_i.lost)))
  else $error("tsd_err_log_chk: overflow set without a lost error");

  a_overflow_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (regs_log_clear_valid_i || regs_log_clear_overflow_i) && !err_log_event_i.valid |=> !overflow_q)
  else $error("tsd_err_log_chk: overflow survived its clear");

endmodule
