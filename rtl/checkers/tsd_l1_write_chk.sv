// L1 memory write checker

module tsd_l1_write_chk
  import tsd_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input bus_commit_t bus_l1_commit_i,
    input bus_cmpl_t   bus_l1_cmpl_i
);

  localparam int unsigned Entries = 2 ** SrcTagW;

  logic [Entries-1:0]                write_open_q;
  logic [Entries-1:0][LineAddrW-1:0] write_line_q;
  logic                              commit_write;
  logic [Entries-1:0]                cmpl_hit;
  logic                              line_open;
  logic                              entry_open;

  // Find a committed request of this L1 that sends line data to the memory side. The
  // requester's own supply counts in the owner bit of a CleanShared or CleanInvalid.
  assign commit_write = bus_l1_commit_i.valid && !bus_l1_commit_i.killed
                     && (bus_l1_commit_i.src == AgentId)
                     && ((bus_l1_commit_i.cmd == CMD_WRITE_BACK)
                         || (((bus_l1_commit_i.cmd == CMD_CLEAN_SHARED)
                              || (bus_l1_commit_i.cmd == CMD_CLEAN_INVALID))
                             && bus_l1_commit_i.owner));

  // Match the acknowledgment of this cycle
  always_comb begin
    cmpl_hit = '0;
    if (bus_l1_cmpl_i.valid && (bus_l1_cmpl_i.dst == AgentId)) begin
      cmpl_hit[bus_l1_cmpl_i.src_tag] = 1'b1;
    end
  end

  // Look for an earlier write of the same line that the memory side has not acknowledged
  always_comb begin
    line_open = 1'b0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (write_open_q[e] && !cmpl_hit[e] && (write_line_q[e] == bus_l1_commit_i.line)) begin
        line_open = 1'b1;
      end
    end
    entry_open = write_open_q[bus_l1_commit_i.src_tag] && !cmpl_hit[bus_l1_commit_i.src_tag];
  end

  // Track writes from commit to acknowledgment, by source tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_open_q <= '0;
      write_line_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (commit_write && (bus_l1_commit_i.src_tag == SrcTagW'(e))) begin
          write_open_q[e] <= 1'b1;
          write_line_q[e] <= bus_l1_commit_i.line;
        end else if (cmpl_hit[e]) begin
          write_open_q[e] <= 1'b0;
        end
      end
    end
  end

  // Check one write of a line at a time from this L1
  a_one_write_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_write |-> !line_open)
  else
    $error(
        "tsd_l1_write_chk: L1 %0d ordered a second write of line 0x%0x while the first is outstanding",
        AgentId,
        bus_l1_commit_i.line
    );

  a_one_write_per_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_write |-> !entry_open)
  else
    $error(
        "tsd_l1_write_chk: L1 %0d entry %0d ordered a write with its last one outstanding",
        AgentId,
        bus_l1_commit_i.src_tag
    );

endmodule
