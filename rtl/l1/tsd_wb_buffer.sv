// L1 writeback buffer

module tsd_wb_buffer
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Pipeline lookup and victims
  input  logic                                 tp_h4_lookup_valid_s1_i,
  input  logic         [LineAddrW-1:0]         tp_h4_lookup_line_s1_i,
  output logic                                 wb_tp_lookup_hit_s1_o,
  // Every victim is dirty, so its state is not kept
  /* verilator lint_off UNUSEDSIGNAL */
  input  l1_victim_t                           tp_wb_victim_s2_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                 wb_tp_victim_ready_o,
  output l1_wake_t                             wb_l1_wake_o,
  input  l1_pend_wr_t  [PendWrites-1:0]        tp_h4_pend_wr_i,

  // Bus broadcasts
  input  logic                                 bus_l1_grant_i,
  input  bus_snoop_t                           bus_l1_snoop_i,
  // The shared and owner bits of a commit and the error of a completion are not needed here;
  // write errors are logged by the memory side
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_commit_t                          bus_l1_commit_i,
  input  bus_cmpl_t                            bus_l1_cmpl_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Snoop pipeline and supply entry
  input  bus_snoop_t                           sp_h4_snoop_s1_i,
  output wb_snoop_t                            wb_sp_match_s1_o,
  input  supply_start_t                        sp_wb_supply_i,
  output logic                                 wb_sp_supply_busy_o,
  output logic                                 wb_sp_supply_done_o,
  output copy_pend_t   [WbEntries-1:0]         wb_mf_copy_pend_o,

  // Bus requests and beats
  output entry_req_t   [WbVictims-1:0]         wb_h4_req_o,
  output bus_beat_t                            wb_h4_beat_o,
  input  logic                                 h4_wb_beat_ready_i,

  // Data array side ports
  output da_side_req_t [Banks-1:0]             wb_h4_side_req_o,
  input  logic         [Banks-1:0]             h4_wb_side_gnt_i,
  input  da_side_rsp_t [Banks-1:0]             da_h4_side_rsp_i
);

  localparam int unsigned VictimW = $clog2(WbVictims);

  typedef struct packed {
    logic          valid;
    logic [WbW-1:0] idx;
  } rd_pend_t;

  wb_entry_t [WbEntries-1:0]                          ent_q;
  wb_entry_t [WbEntries-1:0]                          ent_d;
  logic      [WbEntries-1:0][Banks-1:0][BeatW-1:0]     data_q;
  logic      [WbEntries-1:0][Banks-1:0][BeatWords-1:0] poison_q;

  logic                   victim_ready_q;
  logic [VictimW-1:0]     victim_free_idx_q;
  logic                   victim_alloc;
  logic [WbVictims-1:0]   victim_free;
  logic [WbVictims-1:0]   victim_live_next;
  logic                   cmpl_free_any;
  logic                   give_free_any;

  logic                   grant_t;
  logic                   own_s1;
  logic [WbEntries-1:0]   copied;

  logic [Banks-1:0][WbEntries-1:0] rd_cand;
  logic [Banks-1:0]                rd_pick_valid;
  logic [Banks-1:0][WbW-1:0]       rd_pick;
  rd_pend_t [Banks-1:0]            rd_pend_q;
  rd_pend_t [Banks-1:0]            hold_q;
  l1_pend_wr_t [PendWrites-1:0]    pend_wr_q;

  logic                   beat_valid_q;
  logic [WbW-1:0]         beat_idx_q;
  logic                   beat_num_q;
  logic                   beat_take;
  logic                   beat_last;
  logic [WbEntries-1:0]   job_ready;
  logic                   job_pick_valid;
  logic [WbW-1:0]         job_pick;
  logic                   supply_done_q;

  for (genvar e = 0; e < WbEntries; e++) begin : gen_copied
    assign copied[e] = ent_q[e].valid && (ent_q[e].rd_done == '1);
  end

  // Look up victims for the pass in S1, with the victim taken in S2 this cycle
  always_comb begin
    wb_tp_lookup_hit_s1_o = tp_h4_lookup_valid_s1_i && tp_wb_victim_s2_i.valid &&
                            (tp_wb_victim_s2_i.line == tp_h4_lookup_line_s1_i);
    for (int v = 0; v < WbVictims; v++) begin
      if (ent_q[v].valid && (ent_q[v].line == tp_h4_lookup_line_s1_i) &&
          tp_h4_lookup_valid_s1_i) begin
        wb_tp_lookup_hit_s1_o = 1'b1;
      end
    end
  end

  assign victim_alloc = tp_wb_victim_s2_i.valid && victim_ready_q;

  // Answer the stage 1 broadcast for the victims
  assign own_s1 = sp_h4_snoop_s1_i.src == AgentId;

  always_comb begin
    wb_sp_match_s1_o = '0;
    if (sp_h4_snoop_s1_i.valid && own_s1 && (sp_h4_snoop_s1_i.src_tag >= SrcTagW'(SrcTagWbBase)))
    begin
      // Kill an own grant that the entry no longer wants
      wb_sp_match_s1_o.kill = 1'b1;
      for (int v = 0; v < WbVictims; v++) begin
        if ((sp_h4_snoop_s1_i.src_tag == SrcTagW'(SrcTagWbBase + v)) &&
            ent_q[v].valid && (ent_q[v].phase == VPH_BCAST) &&
            (ent_q[v].tid == sp_h4_snoop_s1_i.tid)) begin
          wb_sp_match_s1_o.kill = 1'b0;
        end
      end
    end else if (sp_h4_snoop_s1_i.valid) begin
      // Kill every request to a line whose WriteBack is ordered, this L1's own MSHRs' too, and
      // supply the line as owner to other agents before then
      for (int v = 0; v < WbVictims; v++) begin
        if (ent_q[v].valid && (ent_q[v].line == sp_h4_snoop_s1_i.line)) begin
          if (ent_q[v].phase == VPH_ORDERED) begin
            wb_sp_match_s1_o.kill = 1'b1;
          end else if (!own_s1 && (ent_q[v].phase != VPH_GIVE)) begin
            wb_sp_match_s1_o.owner  = cmd_wants_data(sp_h4_snoop_s1_i.cmd);
            wb_sp_match_s1_o.shared = sp_h4_snoop_s1_i.cmd == CMD_READ_SHARED;
          end
        end
      end
    end
  end

  // Take the pending row writes a cycle late. A pass that enters S1 after a victim is taken or a
  // copyback starts finds the line gone or in LS_COPY_* and writes no row of it, so every write
  // that can still land is already in last cycle's slots. This keeps the pipeline off the side
  // request path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_wr_q <= '0;
    end else begin
      pend_wr_q <= tp_h4_pend_wr_i;
    end
  end

  // Pick one row read per bank, the supply entry first, and hold a refused one until its grant
  always_comb begin
    rd_cand = '0;
    for (int b = 0; b < Banks; b++) begin
      for (int e = 0; e < WbEntries; e++) begin
        rd_cand[b][e] = ent_q[e].valid && !ent_q[e].rd_sent[b];
        for (int p = 0; p < PendWrites; p++) begin
          if (pend_wr_q[p].valid && (pend_wr_q[p].bank == 1'(b)) &&
              (pend_wr_q[p].set == set_of_line(ent_q[e].line)) &&
              (pend_wr_q[p].way == ent_q[e].way)) begin
            rd_cand[b][e] = 1'b0;
          end
        end
      end
      rd_pick_valid[b] = (rd_cand[b] != '0) || hold_q[b].valid;
      rd_pick[b]       = WbW'(WbSupplyEntry);
      if (!rd_cand[b][WbSupplyEntry]) begin
        for (int v = WbVictims - 1; v >= 0; v--) begin
          if (rd_cand[b][v]) begin
            rd_pick[b] = WbW'(v);
          end
        end
      end
      if (hold_q[b].valid) begin
        rd_pick[b] = hold_q[b].idx;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      wb_h4_side_req_o[b]       = '0;
      wb_h4_side_req_o[b].valid = rd_pick_valid[b];
      for (int e = 0; e < WbEntries; e++) begin
        if (rd_pick[b] == WbW'(e)) begin
          wb_h4_side_req_o[b].tag = tag_of_line(ent_q[e].line);
          wb_h4_side_req_o[b].set = set_of_line(ent_q[e].line);
          wb_h4_side_req_o[b].way = ent_q[e].way;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        hold_q[b].valid <= rd_pick_valid[b] && !h4_wb_side_gnt_i[b];
        hold_q[b].idx   <= rd_pick[b];
      end
    end
  end

  // Remember whose read data returns in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        rd_pend_q[b].valid <= h4_wb_side_gnt_i[b];
        if (h4_wb_side_gnt_i[b]) begin
          rd_pend_q[b].idx <= rd_pick[b];
        end
      end
    end
  end

  // Capture the copied rows
  always_ff @(posedge clk_i) begin
    for (int e = 0; e < WbEntries; e++) begin
      for (int b = 0; b < Banks; b++) begin
        if (rd_pend_q[b].valid && (rd_pend_q[b].idx == WbW'(e))) begin
          data_q[e][b]   <= da_h4_side_rsp_i[b].data;
          poison_q[e][b] <= da_h4_side_rsp_i[b].poison;
        end
      end
    end
  end

  for (genvar e = 0; e < WbEntries; e++) begin : gen_copy_pend
    assign wb_mf_copy_pend_o[e].valid = ent_q[e].valid && (ent_q[e].rd_sent != '1);
    assign wb_mf_copy_pend_o[e].set   = set_of_line(ent_q[e].line);
    assign wb_mf_copy_pend_o[e].way   = ent_q[e].way;
  end

  // Request a WriteBack once the victim is copied
  for (genvar v = 0; v < WbVictims; v++) begin : gen_req
    assign wb_h4_req_o[v].valid        = copied[v] && (ent_q[v].phase == VPH_WAIT);
    assign wb_h4_req_o[v].cmd          = CMD_WRITE_BACK;
    assign wb_h4_req_o[v].line         = ent_q[v].line;
    assign wb_h4_req_o[v].victim_valid = 1'b0;
    assign wb_h4_req_o[v].victim_line  = '0;
  end

  // Send the beats of one job at a time, the supply entry first
  for (genvar e = 0; e < WbEntries; e++) begin : gen_job
    assign job_ready[e] = copied[e] && ent_q[e].job &&
                          !(beat_valid_q && (beat_idx_q == WbW'(e)));
  end

  always_comb begin
    job_pick_valid = job_ready != '0;
    job_pick       = WbW'(WbSupplyEntry);
    if (!job_ready[WbSupplyEntry]) begin
      for (int v = WbVictims - 1; v >= 0; v--) begin
        if (job_ready[v]) begin
          job_pick = WbW'(v);
        end
      end
    end
  end

  assign beat_take = beat_valid_q && h4_wb_beat_ready_i;
  assign beat_last = beat_take && beat_num_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      beat_num_q   <= 1'b0;
    end else if (!beat_valid_q || beat_last) begin
      beat_valid_q <= job_pick_valid;
      beat_idx_q   <= job_pick;
      beat_num_q   <= 1'b0;
    end else if (beat_take) begin
      beat_num_q <= 1'b1;
    end
  end

  always_comb begin
    wb_h4_beat_o       = '0;
    wb_h4_beat_o.valid = beat_valid_q;
    wb_h4_beat_o.beat  = beat_num_q;
    for (int e = 0; e < WbEntries; e++) begin
      if (beat_valid_q && (beat_idx_q == WbW'(e))) begin
        wb_h4_beat_o.tid    = ent_q[e].job_tid;
        wb_h4_beat_o.poison = poison_q[e][beat_num_q];
        wb_h4_beat_o.data   = data_q[e][beat_num_q];
      end
    end
  end

  // Free at most one victim a cycle, so each free has its own wakeup
  assign grant_t = bus_l1_grant_i && bus_l1_snoop_i.valid && (bus_l1_snoop_i.src == AgentId);

  always_comb begin
    victim_free   = '0;
    cmpl_free_any = 1'b0;
    give_free_any = 1'b0;
    for (int v = 0; v < WbVictims; v++) begin
      if (bus_l1_cmpl_i.valid && (bus_l1_cmpl_i.dst == AgentId) &&
          (bus_l1_cmpl_i.src_tag == SrcTagW'(SrcTagWbBase + v)) && ent_q[v].valid &&
          (ent_q[v].phase == VPH_ORDERED) && !ent_q[v].job) begin
        victim_free[v] = 1'b1;
        cmpl_free_any  = 1'b1;
      end
    end
    for (int v = 0; v < WbVictims; v++) begin
      if (!cmpl_free_any && !give_free_any && ent_q[v].valid && (ent_q[v].phase == VPH_GIVE) &&
          !ent_q[v].job && copied[v]) begin
        victim_free[v] = 1'b1;
        give_free_any  = 1'b1;
      end
    end
  end

  // Update the victim entries
  always_comb begin
    ent_d = ent_q;
    for (int v = 0; v < WbVictims; v++) begin
      // Row reads
      for (int b = 0; b < Banks; b++) begin
        if (h4_wb_side_gnt_i[b] && (rd_pick[b] == WbW'(v))) begin
          ent_d[v].rd_sent[b] = 1'b1;
        end
        if (rd_pend_q[b].valid && (rd_pend_q[b].idx == WbW'(v))) begin
          ent_d[v].rd_done[b] = 1'b1;
        end
      end

      // Own grant, checked against the line in case the entry changed since the request
      if (grant_t && (bus_l1_snoop_i.src_tag == SrcTagW'(SrcTagWbBase + v)) &&
          wb_h4_req_o[v].valid && (bus_l1_snoop_i.cmd == CMD_WRITE_BACK) &&
          (bus_l1_snoop_i.line == ent_q[v].line)) begin
        ent_d[v].phase = VPH_BCAST;
        ent_d[v].tid   = bus_l1_snoop_i.tid;
      end

      if (bus_l1_commit_i.valid && ent_q[v].valid) begin
        // Own WriteBack ordered or killed
        if ((bus_l1_commit_i.src == AgentId) &&
            (bus_l1_commit_i.src_tag == SrcTagW'(SrcTagWbBase + v)) &&
            (ent_q[v].phase == VPH_BCAST) && (bus_l1_commit_i.tid == ent_q[v].tid)) begin
          if (bus_l1_commit_i.killed) begin
            ent_d[v].phase = VPH_WAIT;
          end else begin
            ent_d[v].phase   = VPH_ORDERED;
            ent_d[v].job     = 1'b1;
            ent_d[v].job_tid = ent_q[v].tid;
          end
        end

        // Another agent's command on the line while the victim still owns it
        if ((bus_l1_commit_i.src != AgentId) && !bus_l1_commit_i.killed &&
            (bus_l1_commit_i.line == ent_q[v].line) && (ent_q[v].phase == VPH_WAIT)) begin
          if (cmd_wants_data(bus_l1_commit_i.cmd)) begin
            ent_d[v].job     = 1'b1;
            ent_d[v].job_tid = bus_l1_commit_i.tid;
          end
          if (bus_l1_commit_i.cmd != CMD_READ_SHARED) begin
            ent_d[v].phase = VPH_GIVE;
          end
        end
      end

      if (beat_last && (beat_idx_q == WbW'(v))) begin
        ent_d[v].job = 1'b0;
      end

      if (victim_free[v]) begin
        ent_d[v].valid = 1'b0;
      end

      // New victim
      if (victim_alloc && (victim_free_idx_q == VictimW'(v))) begin
        ent_d[v]       = '0;
        ent_d[v].valid = 1'b1;
        ent_d[v].line  = tp_wb_victim_s2_i.line;
        ent_d[v].way   = tp_wb_victim_s2_i.way;
        ent_d[v].phase = VPH_WAIT;
      end
    end

    // Supply entry
    for (int b = 0; b < Banks; b++) begin
      if (h4_wb_side_gnt_i[b] && (rd_pick[b] == WbW'(WbSupplyEntry))) begin
        ent_d[WbSupplyEntry].rd_sent[b] = 1'b1;
      end
      if (rd_pend_q[b].valid && (rd_pend_q[b].idx == WbW'(WbSupplyEntry))) begin
        ent_d[WbSupplyEntry].rd_done[b] = 1'b1;
      end
    end
    if (beat_last && (beat_idx_q == WbW'(WbSupplyEntry))) begin
      ent_d[WbSupplyEntry].valid = 1'b0;
      ent_d[WbSupplyEntry].job   = 1'b0;
    end
    // Take a supply
    if (sp_wb_supply_i.valid) begin
      ent_d[WbSupplyEntry]         = '0;
      ent_d[WbSupplyEntry].valid   = 1'b1;
      ent_d[WbSupplyEntry].line    = sp_wb_supply_i.line;
      ent_d[WbSupplyEntry].way     = sp_wb_supply_i.way;
      ent_d[WbSupplyEntry].job     = 1'b1;
      ent_d[WbSupplyEntry].job_tid = sp_wb_supply_i.tid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_q <= '0;
    end else begin
      ent_q <= ent_d;
    end
  end

  // Report the supply copy once both rows are in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      supply_done_q <= 1'b0;
    end else begin
      supply_done_q <= ent_q[WbSupplyEntry].valid && (ent_q[WbSupplyEntry].rd_done != '1) &&
                       (ent_d[WbSupplyEntry].rd_done == '1);
    end
  end

  assign wb_sp_supply_busy_o = ent_q[WbSupplyEntry].valid;
  assign wb_sp_supply_done_o = supply_done_q;

  // Offer a free victim entry for the next cycle
  always_comb begin
    for (int v = 0; v < WbVictims; v++) begin
      victim_live_next[v] = ent_d[v].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ready_q    <= 1'b0;
      victim_free_idx_q <= '0;
    end else begin
      victim_ready_q <= victim_live_next != '1;
      for (int v = WbVictims - 1; v >= 0; v--) begin
        if (!victim_live_next[v]) begin
          victim_free_idx_q <= VictimW'(v);
        end
      end
    end
  end

  assign wb_tp_victim_ready_o = victim_ready_q;

  // Wake passes waiting on a victim line or a free entry
  always_comb begin
    wb_l1_wake_o = '0;
    for (int v = 0; v < WbVictims; v++) begin
      if (victim_free[v]) begin
        wb_l1_wake_o.wb_free    = 1'b1;
        wb_l1_wake_o.line_valid = 1'b1;
        wb_l1_wake_o.line       = ent_q[v].line;
      end
    end
  end

endmodule
