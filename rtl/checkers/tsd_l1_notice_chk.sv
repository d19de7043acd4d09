// L1 clean-eviction notice and snarf wire checker

module tsd_l1_notice_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  // A checker reads only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                    clk_i,
  input logic                    rst_ni,
  input bus_req_t                l1_bus_req_o,
  input bus_sresp_t              l1_bus_sresp_o,
  input bus_commit_t             bus_l1_commit_i,
  input mshr_entry_t [Mshrs-1:0] entry_i,
  input logic        [Mshrs-1:0] alloc_i,
  input logic        [Mshrs-1:0] notice_bcast_i,
  input l1_alloc_t               tp_mf_alloc_s2_i,
  input l1_install_t             mf_tp_install_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  bus_req_t    [2:0]                  req_q;
  mshr_entry_t [Mshrs-1:0]            entry_q;
  logic        [Mshrs-1:0]            alloc_q;
  bus_sresp_t                         sresp_q;
  bus_commit_t                        commit_q;
  logic                               wire_q;
  logic                               wire_now;
  logic        [Mshrs-1:0]            granted;
  logic        [Mshrs-1:0]            grant_wrong;
  logic        [Mshrs-1:0]            entered_snarf;
  logic                               mshr_tag;
  logic        [MshrW-1:0]            req_idx;
  logic                               req_wrong;
  logic                               clear_in_window;
  logic                               taken_over_notice;
  logic        [Mshrs-1:0]            taker;
  logic        [Mshrs-1:0][LineAddrW-1:0] taker_line;

  // Keep the requests, the entries and the answers of the last cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q    <= '0;
      entry_q  <= '0;
      alloc_q  <= '0;
      sresp_q  <= '0;
      commit_q <= '0;
      wire_q   <= 1'b0;
    end else begin
      req_q    <= {req_q[1:0], l1_bus_req_o};
      entry_q  <= entry_i;
      alloc_q  <= alloc_i;
      sresp_q  <= l1_bus_sresp_o;
      commit_q <= bus_l1_commit_i;
      wire_q   <= wire_now;
    end
  end

  // Check the presented request against the notice its MSHR held a cycle before
  assign mshr_tag = (l1_bus_req_o.src_tag >= SrcTagW'(SrcTagMshrBase)) &&
                    (l1_bus_req_o.src_tag < SrcTagW'(SrcTagMshrBase + Mshrs));
  assign req_idx  = MshrW'(l1_bus_req_o.src_tag - SrcTagW'(SrcTagMshrBase));

  always_comb begin
    req_wrong = 1'b0;
    if (l1_bus_req_o.valid) begin
      if (!mshr_tag) begin
        req_wrong = l1_bus_req_o.victim_valid;
      end else begin
        req_wrong = (l1_bus_req_o.victim_valid != entry_q[req_idx].notice_valid) ||
                    (l1_bus_req_o.victim_valid &&
                     (l1_bus_req_o.victim_line != entry_q[req_idx].notice_line));
      end
    end
  end

  // Find the grants an entry took. The grant carries the request presented two cycles before it.
  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      granted[i]     = entry_i[i].valid && entry_q[i].valid && !alloc_q[i] &&
                       (entry_q[i].phase == MPH_WAIT) && (entry_i[i].phase == MPH_BCAST);
      grant_wrong[i] = granted[i] &&
                       ((req_q[2].src_tag != SrcTagW'(SrcTagMshrBase + i)) ||
                        (req_q[2].victim_valid != entry_i[i].notice_valid) ||
                        (req_q[2].victim_valid &&
                         (req_q[2].victim_line != entry_i[i].notice_line)));
    end
  end

  // Find this cycle's takers of a line: an own commit that brings the line in, a snarf at its
  // commit, and an install that writes the line's state. A CBO's install writes none.
  always_comb begin
    taker      = '0;
    taker_line = '0;
    for (int i = 0; i < Mshrs; i++) begin
      taker_line[i] = entry_i[i].line;
      if (bus_l1_commit_i.valid && !bus_l1_commit_i.killed && entry_i[i].valid) begin
        if ((bus_l1_commit_i.src == AgentId) &&
            (bus_l1_commit_i.src_tag == SrcTagW'(SrcTagMshrBase + i)) &&
            (entry_i[i].phase == MPH_BCAST) && !req_is_cbo(entry_i[i].req)) begin
          taker[i] = 1'b1;
        end
        if (entry_i[i].snarf_pend && (bus_l1_commit_i.tid == entry_i[i].snarf_tid)) begin
          taker[i] = 1'b1;
        end
      end
    end
    if (mf_tp_install_i.valid && !req_is_cbo(entry_i[mf_tp_install_i.idx].req)) begin
      taker[mf_tp_install_i.idx]      = 1'b1;
      taker_line[mf_tp_install_i.idx] = mf_tp_install_i.line;
    end
  end

  always_comb begin
    taken_over_notice = 1'b0;
    for (int j = 0; j < Mshrs; j++) begin
      for (int i = 0; i < Mshrs; i++) begin
        if (taker[j] && (i != j) && entry_i[i].valid && entry_i[i].notice_valid &&
            (entry_i[i].notice_line == taker_line[j])) begin
          taken_over_notice = 1'b1;
        end
      end
    end
  end

  // A new miss never clears a notice that is already on the bus
  assign clear_in_window = tp_mf_alloc_s2_i.valid && !tp_mf_alloc_s2_i.merge &&
                           ((tp_mf_alloc_s2_i.notice_clear & notice_bcast_i) != '0);

  // Match the snarf wire with the entry that snarfs at the commit
  assign wire_now = bus_l1_commit_i.valid && sresp_q.valid && sresp_q.snarf &&
                    (sresp_q.tid == bus_l1_commit_i.tid);

  always_comb begin
    for (int i = 0; i < Mshrs; i++) begin
      entered_snarf[i] = entry_i[i].valid && (entry_i[i].phase == MPH_SNARF) &&
                         !(entry_q[i].valid && (entry_q[i].phase == MPH_SNARF)) &&
                         (entry_i[i].tid == commit_q.tid);
    end
  end

  // Notice kept from allocation to commit, falling only when cleared or taken
  for (genvar i = 0; i < Mshrs; i++) begin : gen_entry
    a_notice_kept: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_i[i].valid && !alloc_i[i]) |=>
        (!entry_i[i].notice_valid ||
         ($past(entry_i[i].notice_valid) &&
          (entry_i[i].notice_line == $past(entry_i[i].notice_line)))));

    a_notice_before_commit: assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_i[i].valid && entry_i[i].notice_valid) |->
        ((entry_i[i].phase inside {MPH_WAIT, MPH_BCAST}) &&
         (entry_i[i].req inside {MREQ_SHARED, MREQ_UNIQUE, MREQ_ZERO}) &&
         (entry_i[i].notice_line != entry_i[i].line)));

    a_granted_notice_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !grant_wrong[i]);
  end

  a_notice_on_request: assert property (@(posedge clk_i) disable iff (!rst_ni) !req_wrong);

  a_notice_with_miss: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_bus_req_o.valid && l1_bus_req_o.victim_valid) |->
      (l1_bus_req_o.cmd inside {CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_MAKE_UNIQUE}));

  // A miss to a notice line never commits, snarfs or installs before that notice's commit
  a_no_take_before_notice: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !taken_over_notice);

  a_no_clear_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !clear_in_window);

  // The snarf wire is set exactly when an MSHR takes the committed response as its fill
  a_snarf_wire_answer: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_bus_sresp_o.valid && l1_bus_sresp_o.snarf) |->
      (l1_bus_sresp_o.shared && !l1_bus_sresp_o.kill));

  a_snarf_wire_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wire_now |-> ((bus_l1_commit_i.cmd == CMD_READ_SHARED) && (bus_l1_commit_i.src != AgentId)));

  a_snarf_wire_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (commit_q.valid && !commit_q.killed) |-> (wire_q == (entered_snarf != '0)));

  a_snarf_only_committed: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (entered_snarf != '0) |-> (commit_q.valid && !commit_q.killed && wire_q));

endmodule
