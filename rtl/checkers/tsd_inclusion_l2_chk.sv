// Inclusion checker, L2 bank side

module tsd_inclusion_l2_chk
  import tsd_pkg::*;
  import tsd_l2_pkg::*;
  import tsd_inclusion_pkg::*;
#(
    parameter logic [L2BankW-1:0] BankId = '0
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sweep_i,
    input logic       [L2SetW-1:0]  sweep_set_i,
    input l2_tag_wr_t               tag_wr_i,
    input l2_hold_t   [L2Mshrs-1:0] mshr_hold_i
);

  // An L1 drops a line at most one cycle after the bank drops it
  localparam int unsigned DropGrace = 2;

  typedef struct {
    logic [LineAddrW-1:0] line;
    longint               due;
  } drop_t;

  l2_tag_t  shadow[L2Sets][L2Ways];
  drop_t    drops[$];
  l2_hold_t hold_last[L2Mshrs];
  longint   cycle;

  // Where the bank holds a line for an L1
  function automatic bit present(input logic [LineAddrW-1:0] line, input int unsigned core);
    logic [L2SetW-1:0] set;
    set = l2_set_of(line);
    for (int way = 0; way < L2Ways; way++) begin
      if (shadow[set][way].valid && (shadow[set][way].tag == l2_tag_of(line)) &&
          shadow[set][way].inl1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit filling(input logic [LineAddrW-1:0] line);
    for (int m = 0; m < L2Mshrs; m++) begin
      if (mshr_hold_i[m].valid && (mshr_hold_i[m].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      taken[BankId].delete();
      drops.delete();
      for (int m = 0; m < L2Mshrs; m++) hold_last[m] = '0;
      cycle = 0;
    end else begin
      cycle++;

      // Check every line an L1 took in this cycle
      while (taken[BankId].size() > 0) begin
        taken_t item;
        item = taken[BankId].pop_front();
        taken_checks++;
        a_taken_present :
        assert (present(item.line, item.core) || filling(item.line))
        else
          $error("inclusion: L1 %0d holds line 0x%0x, which L2 bank %0d neither marks present nor fills",
                 item.core, item.line, BankId);
      end

      // Check that no L1 still holds a line the bank dropped
      while ((drops.size() > 0) && (drops[0].due <= cycle)) begin
        drop_t item;
        int    core;
        item = drops.pop_front();
        core = holder_of(item.line);
        drop_checks++;
        a_dropped_absent :
        assert ((core < 0) || present(item.line, core) || filling(item.line))
        else
          $error("inclusion: L2 bank %0d dropped line 0x%0x or its presence while L1 %0d holds it",
                 BankId, item.line, core);
      end

      // Check a line that an MSHR lets go
      for (int m = 0; m < L2Mshrs; m++) begin
        if (hold_last[m].valid &&
            (!mshr_hold_i[m].valid || (mshr_hold_i[m].line != hold_last[m].line))) begin
          int core;
          core = holder_of(hold_last[m].line);
          release_checks++;
          a_released_present :
          assert ((core < 0) || present(hold_last[m].line, core) || filling(hold_last[m].line))
          else
            $error("inclusion: L2 bank %0d MSHR %0d let go of line 0x%0x, held by L1 %0d, unmarked",
                   BankId, m, hold_last[m].line, core);
        end
        hold_last[m] = mshr_hold_i[m];
      end

      // Follow the tag array, noting each line whose presence is dropped
      if (sweep_i) begin
        for (int way = 0; way < L2Ways; way++) shadow[sweep_set_i][way] = '0;
      end else if (tag_wr_i.valid) begin
        l2_tag_t old_entry;
        l2_tag_t new_entry;
        old_entry = shadow[tag_wr_i.set][tag_wr_i.way];
        new_entry = tag_wr_i.entry;
        if (old_entry.valid && old_entry.inl1 &&
            !(new_entry.valid && new_entry.inl1 && (new_entry.tag == old_entry.tag))) begin
          drops.push_back('{line: l2_line_of(old_entry.tag, tag_wr_i.set, BankId),
                            due: cycle + DropGrace});
        end
        shadow[tag_wr_i.set][tag_wr_i.way] = new_entry;
      end
    end
  end

  // Report the checks made, to show that the checker ran
  if (BankId == '0) begin : gen_summary
    final begin
      $display("inclusion: %0d taken, %0d dropped and %0d released lines checked", taken_checks,
               drop_checks, release_checks);
    end
  end

endmodule
