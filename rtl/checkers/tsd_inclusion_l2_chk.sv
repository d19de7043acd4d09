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
    logic [MaxCores-1:0]  cores;
    longint               due;
  } drop_t;

  l2_tag_t  shadow[L2Sets][L2Ways];
  drop_t    drops[$];
  l2_hold_t hold_last[L2Mshrs];
  longint   cycle;

  // Whether the bank marks a line present for one L1, in the array or in the MSHR that will
  // write the line's presence
  function automatic bit present(input logic [LineAddrW-1:0] line, input int unsigned core);
    logic [L2SetW-1:0] set;
    set = l2_set_of(line);
    for (int way = 0; way < L2Ways; way++) begin
      if (shadow[set][way].valid && (shadow[set][way].tag == l2_tag_of(line)) &&
          shadow[set][way].presence[core]) begin
        return 1'b1;
      end
    end
    for (int m = 0; m < L2Mshrs; m++) begin
      if (mshr_hold_i[m].valid && (mshr_hold_i[m].line == line) && mshr_hold_i[m].presence[core])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Check every L1 of a set of cores that still holds the line
  function automatic void check_holders(input logic [LineAddrW-1:0] line,
                                        input logic [MaxCores-1:0] cores, input string what);
    logic [MaxCores-1:0] holders;
    holders = holders_of(line) & cores;
    for (int core = 0; core < MaxCores; core++) begin
      if (holders[core]) begin
        a_holder_present :
        assert (present(line, core))
        else
          $error("inclusion: L1 %0d holds line 0x%0x, whose bit L2 bank %0d cleared (%s)", core,
                 line, BankId, what);
      end
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      taken[BankId].delete();
      drops.delete();
      for (int m = 0; m < L2Mshrs; m++) hold_last[m] = '0;
      cycle = 0;
    end else begin
      cycle++;

      // Follow the tag array, noting the L1s whose bits each write clears. The write of this
      // cycle is taken first, because a lookup of the same cycle already sees it.
      if (sweep_i) begin
        for (int way = 0; way < L2Ways; way++) shadow[sweep_set_i][way] = '0;
      end else if (tag_wr_i.valid) begin
        l2_tag_t             old_entry;
        l2_tag_t             new_entry;
        logic [MaxCores-1:0] cleared;
        old_entry = shadow[tag_wr_i.set][tag_wr_i.way];
        new_entry = tag_wr_i.entry;
        cleared = '0;
        if (old_entry.valid) begin
          cleared = old_entry.presence;
          if (new_entry.valid && (new_entry.tag == old_entry.tag)) begin
            cleared = old_entry.presence & ~new_entry.presence;
          end
        end
        if (cleared != '0) begin
          drops.push_back('{line: l2_line_of(old_entry.tag, tag_wr_i.set, BankId),
                            cores: cleared, due: cycle + DropGrace});
        end
        shadow[tag_wr_i.set][tag_wr_i.way] = new_entry;
      end

      // Check every line an L1 took in this cycle
      while (taken[BankId].size() > 0) begin
        taken_t item;
        item = taken[BankId].pop_front();
        taken_checks++;
        a_taken_present :
        assert (present(item.line, item.core))
        else
          $error("inclusion: L1 %0d holds line 0x%0x, which L2 bank %0d marks present for it nowhere",
                 item.core, item.line, BankId);
      end

      // Check that no L1 still holds a line whose bit the bank cleared
      while ((drops.size() > 0) && (drops[0].due <= cycle)) begin
        drop_t item;
        item = drops.pop_front();
        drop_checks++;
        check_holders(item.line, item.cores, "array");
      end

      // Check a line that an MSHR lets go, for every L1
      for (int m = 0; m < L2Mshrs; m++) begin
        if (hold_last[m].valid &&
            (!mshr_hold_i[m].valid || (mshr_hold_i[m].line != hold_last[m].line))) begin
          release_checks++;
          check_holders(hold_last[m].line, '1, $sformatf("MSHR %0d let go", m));
        end
        hold_last[m] = mshr_hold_i[m];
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
