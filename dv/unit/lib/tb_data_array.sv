// Data array test

module tb_data_array;
  import tsd_stim_pkg::*;

  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_lib_tb_pkg::*;

  localparam int unsigned TestSets = 8;
  localparam int unsigned Phases   = 10;
  localparam int unsigned Cycles   = 600;

  // Word status kept by the reference
  typedef enum logic [1:0] {
    WORD_CLEAN     = 2'd0,
    WORD_CORRECTED = 2'd1,
    WORD_BAD       = 2'd2
  } word_status_e;

  typedef struct packed {
    logic [RowW-1:0]                    raw;
    logic [WordsPerRow-1:0][WordW-1:0]  data;
    word_status_e [WordsPerRow-1:0]     status;
  } ref_row_t;

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
    ref_row_t          row;
  } side_op_t;

  logic                       clk;
  logic                       rst_n;
  da_rd_t                     rd;
  da_sel_t                    sel;
  da_out_t                    out;
  da_wr_t                     wr;
  da_side_req_t [Banks-1:0]   side_req;
  logic [Banks-1:0]           side_gnt;
  da_side_rsp_t [Banks-1:0]   side_rsp;

  ref_row_t                   model[Banks][Ways][Sets];
  logic [IndexW-1:0]          test_set[TestSets];
  bit                         ready;

  int unsigned                rd_percent;
  int unsigned                wr_percent;
  int unsigned                side_percent;

  // Reads in flight
  logic                       s1_valid;
  ref_row_t [Ways-1:0]        s1_rows;
  logic                       s2_valid;
  ref_row_t                   s2_row;
  logic [RowSelW-1:0]         s2_word;
  side_op_t [Banks-1:0]       side_pending;
  logic [Banks-1:0]           side_rsp_due;
  ref_row_t [Banks-1:0]       side_rsp_row;
  logic                       prev_rst_n;

  int unsigned                passed;
  int unsigned                failed;
  int unsigned                seen_pipe_clean;
  int unsigned                seen_pipe_corrected;
  int unsigned                seen_pipe_bad;
  int unsigned                seen_side_read;
  int unsigned                seen_side_corrected;
  int unsigned                seen_side_poison;
  int unsigned                seen_side_write;
  int unsigned                seen_side_refused;
  int unsigned                seen_first_cycle;

  tsd_data_array u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .tp_da_rd_s0_i   (rd),
    .tp_da_sel_s1_i  (sel),
    .da_tp_out_s2_o  (out),
    .tp_da_wr_s3_i   (wr),
    .h4_da_side_req_i(side_req),
    .da_h4_side_gnt_o(side_gnt),
    .da_h4_side_rsp_o(side_rsp),
    .da_l1_err_o       (),
    .l1_da_err_ready_i (1'b1),
    .regs_da_inj_i     ('0),
    .da_regs_inj_done_o()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Record one check
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("tb_data_array: %s", what);
      end
    end
  endfunction

  // Build a reference row. Each word is clean, has one or two flipped bits, or is poisoned.
  function automatic ref_row_t make_row(input bit with_errors, input logic [3:0] poison);
    ref_row_t row;
    int unsigned pick;
    int unsigned first_bit;
    int unsigned second_bit;
    logic [CodeBits-1:0] code;
    for (int unsigned i = 0; i < WordsPerRow; i++) begin
      row.data[i]   = random_word();
      row.status[i] = poison[i] ? WORD_BAD : WORD_CLEAN;
      code          = ref_encode(row.data[i], poison[i]);
      pick          = with_errors ? stim_range(StreamTest, 99) : 0;
      if (!poison[i] && (pick >= 80) && (pick < 95)) begin
        first_bit       = stim_range(StreamTest, CodeBits - 1);
        code[first_bit] = ~code[first_bit];
        row.status[i]   = WORD_CORRECTED;
      end else if (!poison[i] && (pick >= 95)) begin
        first_bit  = stim_range(StreamTest, CodeBits - 1);
        second_bit = (first_bit + stim_range(StreamTest, CodeBits - 1, 1)) % CodeBits;
        code[first_bit]  = ~code[first_bit];
        code[second_bit] = ~code[second_bit];
        row.status[i]    = WORD_BAD;
      end
      row.raw[i*CodeBits+:CodeBits] = code;
    end
    return row;
  endfunction

  // Draw a poison mask with each word poisoned one time in ten
  function automatic logic [3:0] random_poison();
    logic [3:0] mask;
    for (int unsigned i = 0; i < WordsPerRow; i++) begin
      mask[i] = (stim_range(StreamTest, 9) == 0);
    end
    return mask;
  endfunction

  // Check the S2 output against the reference row
  function automatic void check_pipe(input ref_row_t row, input logic [RowSelW-1:0] word);
    check(out.row === row.raw, $sformatf("S2 raw row %h, expected %h", out.row, row.raw));
    case (row.status[word])
      WORD_CLEAN: begin
        seen_pipe_clean++;
        check((out.word === row.data[word]) && !out.corrected && !out.uncorrectable,
              $sformatf("S2 word %0d is %h c%0b u%0b, expected clean %h", word, out.word,
                        out.corrected, out.uncorrectable, row.data[word]));
      end
      WORD_CORRECTED: begin
        seen_pipe_corrected++;
        check((out.word === row.data[word]) && out.corrected && !out.uncorrectable,
              $sformatf("S2 word %0d is %h c%0b u%0b, expected corrected %h", word,
                        out.word, out.corrected, out.uncorrectable, row.data[word]));
      end
      default: begin
        seen_pipe_bad++;
        check(!out.corrected && out.uncorrectable,
              $sformatf("S2 word %0d c%0b u%0b, expected uncorrectable", word, out.corrected,
                        out.uncorrectable));
      end
    endcase
  endfunction

  // Check a side read response against the reference row
  function automatic void check_side(input int unsigned bank, input ref_row_t row);
    logic any_corrected;
    seen_side_read++;
    any_corrected = 1'b0;
    for (int unsigned i = 0; i < WordsPerRow; i++) begin
      if (row.status[i] == WORD_BAD) begin
        seen_side_poison++;
        check(side_rsp[bank].poison[i] === 1'b1,
              $sformatf("bank %0d side word %0d not flagged as poison", bank, i));
      end else begin
        check((side_rsp[bank].poison[i] === 1'b0)
              && (side_rsp[bank].data[i*WordW+:WordW] === row.data[i]),
              $sformatf("bank %0d side word %0d is %h p%0b, expected %h", bank, i,
                        side_rsp[bank].data[i*WordW+:WordW], side_rsp[bank].poison[i],
                        row.data[i]));
      end
      any_corrected |= (row.status[i] == WORD_CORRECTED);
    end
    if (any_corrected) begin
      seen_side_corrected++;
    end
    check(side_rsp[bank].corrected === any_corrected,
          $sformatf("bank %0d side corrected %0b, expected %0b", bank, side_rsp[bank].corrected,
                    any_corrected));
  endfunction

  // Drop every request at once when reset is asserted, as the requesters do
  always @(negedge rst_n) begin
    rd       = '0;
    sel      = '0;
    wr       = '0;
    side_req = '0;
  end

  // Score each edge, then drive the next cycle
  always @(posedge clk) begin
    logic [Banks-1:0] bank_busy;
    logic             first_cycle;

    // Score responses due at this edge
    first_cycle = rst_n && !prev_rst_n;
    if (rst_n) begin
      if (s2_valid) begin
        check(out.valid === 1'b1, "S2 valid missing");
        check_pipe(s2_row, s2_word);
      end else begin
        check(out.valid === 1'b0, "S2 valid without a select");
      end
      for (int unsigned b = 0; b < Banks; b++) begin
        check(side_rsp[b].valid === side_rsp_due[b],
              $sformatf("bank %0d side response valid %0b, expected %0b", b,
                        side_rsp[b].valid, side_rsp_due[b]));
        if (side_rsp_due[b]) begin
          check_side(b, side_rsp_row[b]);
        end
      end
    end

    // Advance the read pipeline
    s2_valid = rst_n && sel.valid;
    if (sel.valid) begin
      s2_row  = s1_rows[sel.way];
      s2_word = sel.word;
    end
    s1_valid = rst_n && rd.valid;
    if (rd.valid) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        s1_rows[w] = model[rd.bank][w][rd.set];
      end
      if (first_cycle) begin
        seen_first_cycle++;
      end
    end

    // Check side grants, then take granted side operations
    side_rsp_due = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_busy[b] = (rd.valid && (rd.bank == b[0])) || (wr.valid && (wr.bank == b[0]));
      if (rst_n) begin
        check(side_gnt[b] === (side_req[b].valid && !bank_busy[b] && !first_cycle),
              $sformatf("bank %0d side grant %0b, request %0b, busy %0b", b, side_gnt[b],
                        side_req[b].valid, bank_busy[b]));
      end
      if (side_req[b].valid && !side_gnt[b]) begin
        seen_side_refused++;
      end
      if (side_req[b].valid && side_gnt[b]) begin
        if (side_pending[b].write) begin
          model[b][side_pending[b].way][side_pending[b].set] = side_pending[b].row;
          seen_side_write++;
        end else begin
          side_rsp_due[b] = 1'b1;
          side_rsp_row[b] = model[b][side_pending[b].way][side_pending[b].set];
        end
        side_pending[b].valid = 1'b0;
      end
    end

    // Take the S3 write
    if (wr.valid) begin
      model[wr.bank][wr.way][wr.set] = make_row_from_raw(wr.row);
    end
    prev_rst_n = rst_n;

    #1;
    if (rst_n && ready) begin
      drive_next();
    end
  end

  // The S3 row is kept with the status chosen when it was built
  ref_row_t staged_row;

  function automatic ref_row_t make_row_from_raw(input logic [RowW-1:0] raw);
    ref_row_t row;
    row     = staged_row;
    row.raw = raw;
    return row;
  endfunction

  // Choose the next cycle's requests
  task automatic drive_next();
    // S1 select for last cycle's read
    sel = '0;
    if (s1_valid && (stim_range(StreamTest, 9) != 0)) begin
      sel.valid = 1'b1;
      sel.way   = WayW'(stim_word(StreamTest));
      sel.word  = RowSelW'(stim_word(StreamTest));
    end

    // S0 read
    rd = '0;
    if (stim_range(StreamTest, 99) < rd_percent) begin
      rd.valid = 1'b1;
      rd.bank  = 1'(stim_word(StreamTest));
      rd.set   = test_set[stim_range(StreamTest, TestSets - 1)];
    end

    // S3 write, never to the bank S0 reads
    wr = '0;
    if (stim_range(StreamTest, 99) < wr_percent) begin
      wr.valid   = 1'b1;
      wr.bank    = rd.valid ? !rd.bank : 1'(stim_word(StreamTest));
      wr.set     = test_set[stim_range(StreamTest, TestSets - 1)];
      wr.way     = WayW'(stim_word(StreamTest));
      staged_row = make_row(1'b1, random_poison());
      wr.row     = staged_row.raw;
    end

    // Side requests are held until granted
    for (int unsigned b = 0; b < Banks; b++) begin
      if (!side_pending[b].valid && (stim_range(StreamTest, 99) < side_percent)) begin
        side_pending[b].valid = 1'b1;
        side_pending[b].write = 1'(stim_range(StreamTest, 1));
        side_pending[b].set   = test_set[stim_range(StreamTest, TestSets - 1)];
        side_pending[b].way   = WayW'(stim_word(StreamTest));
        side_pending[b].row   = make_row(1'b0, random_poison());
      end
      side_req[b].valid  = side_pending[b].valid;
      side_req[b].write  = side_pending[b].write;
      side_req[b].set    = side_pending[b].set;
      side_req[b].way    = side_pending[b].way;
      side_req[b].data   = side_pending[b].row.data;
      side_req[b].poison = poison_of(side_pending[b].row);
    end
  endtask

  // Poison mask of a side write row
  function automatic logic [3:0] poison_of(input ref_row_t row);
    logic [3:0] mask;
    for (int unsigned i = 0; i < WordsPerRow; i++) begin
      mask[i] = (row.status[i] == WORD_BAD);
    end
    return mask;
  endfunction

  // Fill every test row through S3, then run random phases with a reset in each
  initial begin
    passed              = 0;
    failed              = 0;
    seen_pipe_clean     = 0;
    seen_pipe_corrected = 0;
    seen_pipe_bad       = 0;
    seen_side_read      = 0;
    seen_side_corrected = 0;
    seen_side_poison    = 0;
    seen_side_write     = 0;
    seen_side_refused   = 0;
    seen_first_cycle    = 0;
    ready               = 1'b0;
    rd_percent          = 0;
    wr_percent          = 0;
    side_percent        = 0;
    s1_valid            = 1'b0;
    s2_valid            = 1'b0;
    side_pending        = '0;
    side_rsp_due        = '0;
    prev_rst_n          = 1'b0;
    rd                  = '0;
    sel                 = '0;
    wr                  = '0;
    side_req            = '0;

    // Pick distinct test sets
    for (int unsigned i = 0; i < TestSets; i++) begin
      test_set[i] = IndexW'(i * 16 + stim_range(StreamTest, 15));
    end

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    $display("tb_data_array: filling %0d rows", Banks * Ways * TestSets);
    @(posedge clk);
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned i = 0; i < TestSets; i++) begin
          #1;
          staged_row = make_row(1'b0, '0);
          wr.valid   = 1'b1;
          wr.bank    = b[0];
          wr.way     = WayW'(w);
          wr.set     = test_set[i];
          wr.row     = staged_row.raw;
          @(posedge clk);
        end
      end
    end
    #1;
    wr    = '0;
    ready = 1'b1;

    for (int unsigned phase = 0; phase < Phases; phase++) begin
      rd_percent   = stim_range(StreamTest, 90, 20);
      wr_percent   = stim_range(StreamTest, 50, 5);
      side_percent = stim_range(StreamTest, 90, 10);
      $display("tb_data_array: phase %0d, read %0d%%, write %0d%%, side %0d%%", phase,
               rd_percent, wr_percent, side_percent);
      repeat (stim_range(StreamTest, Cycles, Cycles / 2)) @(posedge clk);
      #3 rst_n = 1'b0;
      side_pending = '0;
      s1_valid     = 1'b0;
      s2_valid     = 1'b0;
      side_rsp_due = '0;
      repeat (stim_range(StreamTest, 3, 1)) @(posedge clk);
      #3 rst_n = 1'b1;

      // Offer a read and both side requests in the first cycle after reset
      rd.valid = 1'b1;
      rd.bank  = 1'(stim_word(StreamTest));
      rd.set   = test_set[stim_range(StreamTest, TestSets - 1)];
      for (int unsigned b = 0; b < Banks; b++) begin
        side_pending[b].valid = 1'b1;
        side_pending[b].write = 1'b0;
        side_pending[b].set   = test_set[stim_range(StreamTest, TestSets - 1)];
        side_pending[b].way   = WayW'(stim_word(StreamTest));
        side_req[b].valid     = 1'b1;
        side_req[b].write     = 1'b0;
        side_req[b].set       = side_pending[b].set;
        side_req[b].way       = side_pending[b].way;
      end
    end
    repeat (10) @(posedge clk);

    $display("tb_data_array: S2 words clean %0d, corrected %0d, uncorrectable %0d",
             seen_pipe_clean, seen_pipe_corrected, seen_pipe_bad);
    $display("tb_data_array: side reads %0d (corrected %0d, poison words %0d), writes %0d",
             seen_side_read, seen_side_corrected, seen_side_poison, seen_side_write);
    $display("tb_data_array: side requests held %0d cycles, reads in a first cycle %0d",
             seen_side_refused, seen_first_cycle);
    check(seen_pipe_clean > 0, "no clean S2 word seen");
    check(seen_pipe_corrected > 0, "no corrected S2 word seen");
    check(seen_pipe_bad > 0, "no uncorrectable S2 word seen");
    check(seen_side_read > 0, "no side read seen");
    check(seen_side_corrected > 0, "no corrected side read seen");
    check(seen_side_poison > 0, "no poisoned side word seen");
    check(seen_side_write > 0, "no side write seen");
    check(seen_side_refused > 0, "no side request held");
    check(seen_first_cycle >= Phases, "reads in the first cycle after reset missing");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_data_array: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
