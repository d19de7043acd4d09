// L1 snoop pipeline

module tsd_snoop_pipe
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_atomics_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Bus broadcasts and snoop response
  input  bus_snoop_t                          bus_l1_snoop_i,
  // The owner bit of a commit is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_commit_t                         bus_l1_commit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output bus_sresp_t                          l1_bus_sresp_o,

  // Duplicate tags and line states
  input  l1_tag_wr_t                          tp_sp_tag_wr_i,
  output logic          [IndexW-1:0]          sp_tp_state_rd_set_o,
  input  line_state_e   [Ways-1:0]            tp_sp_state_rd_row_i,
  output l1_state_wr_t                        sp_tp_state_wr_o,
  output l1_window_t    [SnoopWindow-1:0]     sp_tp_window_o,

  // MSHR and writeback matches of the stage 1 broadcast
  output bus_snoop_t                          sp_h4_snoop_s1_o,
  input  mshr_snoop_t                         mf_sp_match_s1_i,
  input  wb_snoop_t                           wb_sp_match_s1_i,

  // Supply entry
  output supply_start_t                       sp_wb_supply_o,
  input  logic                                wb_sp_supply_busy_i,
  input  logic                                wb_sp_supply_done_i,

  // Forward-progress windows and the events that end reservations. The way of a protected
  // line is not needed to match a snoop.
  /* verilator lint_off UNUSEDSIGNAL */
  input  au_protect_t   [ThreadsPerCore-1:0]  au_sp_protect_i = '0,
  /* verilator lint_on UNUSEDSIGNAL */
  output au_line_t                            sp_au_kill_o,
  output au_line_t                            sp_au_commit_o,
  output au_line_t                            sp_au_inval_o
);

  // Snoop decision carried from stage 2 to the commit
  typedef struct packed {
    logic                 valid;
    logic                 held_kill;
    logic [TxnIdW-1:0]    tid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    logic                 change;
    line_state_e          next;
    logic                 supply;
    logic                 own_clean;
    line_state_e          final_state;
  } snoop_dec_t;

  // Stage 2 register: tag and state lookup done
  typedef struct packed {
    logic                 valid;
    logic [TxnIdW-1:0]    tid;
    logic [LineAddrW-1:0] line;
    logic [WayW-1:0]      way;
    logic                 kill;
    logic                 owner;
    logic                 shared;
    logic                 snarf;
    logic                 change;
    line_state_e          next;
    logic                 supply;
    logic                 own_clean;
    line_state_e          final_state;
  } snoop_s2_t;

  // Final state of a supplied line, written once its rows are copied
  typedef struct packed {
    logic              valid;
    logic              ready;
    logic [IndexW-1:0] set;
    logic [WayW-1:0]   way;
    line_state_e       state;
  } final_wr_t;

  bus_snoop_t                   snoop_s1_q;
  logic                         byp_valid_s1_q;
  logic         [TagRowW-1:0]   byp_row_s1_q;
  logic         [TagRowW-1:0]   ram_row_s1;
  logic         [TagRowW-1:0]   tag_row_s1;
  logic                         own_s1;
  logic         [Ways-1:0]      way_hit_s1;
  logic                         hit_s1;
  logic         [WayW-1:0]      hit_way_s1;
  line_state_e                  hit_state_s1;
  logic                         kill_s1;
  logic                         window_kill_s1;
  logic                         own_cbo_s1;
  logic                         other_commit;
  snoop_s2_t                    s2_d;
  snoop_s2_t                    s2_q;

  logic                         supply_busy_s2;
  logic                         kill_s2;
  bus_sresp_t                   sresp_q;
  snoop_dec_t                   s3_q;
  snoop_dec_t                   s4_q;
  logic                         commit_hit_s4;
  l1_state_wr_t                 commit_wr;
  line_state_e                  final_state_s4;
  final_wr_t                    final_q;

  // Duplicate tags, written with the processor copy
  tsd_ram_1r1w #(
    .Depth(Sets),
    .Width(TagRowW)
  ) u_dup_tags (
    .clk_i    (clk_i),
    .rd_en_i  (bus_l1_snoop_i.valid),
    .rd_addr_i(set_of_line(bus_l1_snoop_i.line)),
    .rd_data_o(ram_row_s1),
    .wr_en_i  (tp_sp_tag_wr_i.valid),
    .wr_addr_i(tp_sp_tag_wr_i.set),
    .wr_data_i(tp_sp_tag_wr_i.row)
  );

  // Register the broadcast and a same-set tag write, since the RAM returns the old row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_s1_q     <= '0;
      byp_valid_s1_q <= 1'b0;
      byp_row_s1_q   <= '0;
    end else begin
      snoop_s1_q     <= bus_l1_snoop_i;
      byp_valid_s1_q <= bus_l1_snoop_i.valid && tp_sp_tag_wr_i.valid &&
                        (tp_sp_tag_wr_i.set == set_of_line(bus_l1_snoop_i.line));
      if (tp_sp_tag_wr_i.valid) begin
        byp_row_s1_q <= tp_sp_tag_wr_i.row;
      end
    end
  end

  assign tag_row_s1           = byp_valid_s1_q ? byp_row_s1_q : ram_row_s1;
  assign sp_tp_state_rd_set_o = set_of_line(snoop_s1_q.line);
  assign sp_h4_snoop_s1_o     = snoop_s1_q;
  assign own_s1               = snoop_s1_q.src == AgentId;

  // Compare the tags of every way
  always_comb begin
    hit_s1       = 1'b0;
    hit_way_s1   = '0;
    hit_state_s1 = LS_I;
    for (int w = 0; w < Ways; w++) begin
      way_hit_s1[w] = (tag_row_s1[w*TagW+:TagW] == tag_of_line(snoop_s1_q.line)) &&
          (tp_sp_state_rd_row_i[w] != LS_I);
      if (way_hit_s1[w]) begin
        hit_s1       = 1'b1;
        hit_way_s1   = WayW'(w);
        hit_state_s1 = tp_sp_state_rd_row_i[w];
      end
    end
  end

  assign own_cbo_s1 = own_s1 && ((snoop_s1_q.cmd == CMD_CLEAN_SHARED) ||
                                 (snoop_s1_q.cmd == CMD_CLEAN_INVALID) ||
                                 (snoop_s1_q.cmd == CMD_MAKE_INVALID));

  // Kill another agent's command on a line that a forward-progress window protects
  always_comb begin
    window_kill_s1 = 1'b0;
    for (int unsigned t = 0; t < ThreadsPerCore; t++) begin
      if (au_sp_protect_i[t].valid && (au_sp_protect_i[t].line == snoop_s1_q.line)) begin
        window_kill_s1 = snoop_s1_q.valid && !own_s1;
      end
    end
  end

  // Kill an own grant that is no longer wanted, an own Upgrade whose line was taken away before
  // its grant, and any command on a line in transition here. An own request to a line still in
  // copyback is killed too, so its install cannot come before the copy's final state.
  always_comb begin
    kill_s1 = mf_sp_match_s1_i.kill || wb_sp_match_s1_i.kill || window_kill_s1 ||
              (hit_s1 && ((hit_state_s1 == LS_COPY_O) || (hit_state_s1 == LS_COPY_I)));
    if (own_s1) begin
      kill_s1 = kill_s1 || ((snoop_s1_q.cmd == CMD_UPGRADE) &&
                            !(hit_s1 && ((hit_state_s1 == LS_UPG_S) ||
                                         (hit_state_s1 == LS_UPG_O))));
    end
  end

  // Work out the answer and the state change of another agent's command
  always_comb begin
    s2_d        = '0;
    s2_d.valid  = snoop_s1_q.valid;
    s2_d.tid    = snoop_s1_q.tid;
    s2_d.line   = snoop_s1_q.line;
    s2_d.way    = hit_way_s1;
    s2_d.next   = hit_state_s1;
    s2_d.final_state = hit_state_s1;
    s2_d.kill        = kill_s1;

    if (!own_s1) begin
      s2_d.owner  = wb_sp_match_s1_i.owner;
      s2_d.shared = mf_sp_match_s1_i.shared || wb_sp_match_s1_i.shared;
      // An MSHR answers shared only for a ReadShared whose response it takes if it commits
      s2_d.snarf  = mf_sp_match_s1_i.shared;
      if (hit_s1) begin
        unique case (hit_state_s1)
          LS_M, LS_O, LS_UPG_O: begin
            if ((snoop_s1_q.cmd == CMD_READ_SHARED) || (snoop_s1_q.cmd == CMD_CLEAN_SHARED)) begin
              s2_d.supply      = 1'b1;
              s2_d.shared      = 1'b1;
              s2_d.change      = 1'b1;
              s2_d.next        = LS_COPY_O;
              s2_d.final_state = (hit_state_s1 == LS_UPG_O) ? LS_UPG_O : LS_O;
            end else if (cmd_wants_data(snoop_s1_q.cmd)) begin
              s2_d.supply      = 1'b1;
              s2_d.change      = 1'b1;
              s2_d.next        = LS_COPY_I;
              s2_d.final_state = (hit_state_s1 == LS_UPG_O) ? LS_FILL : LS_I;
            end else if (cmd_invalidates(snoop_s1_q.cmd)) begin
              s2_d.change = 1'b1;
              s2_d.next   = (hit_state_s1 == LS_UPG_O) ? LS_FILL : LS_I;
            end
          end
          LS_E, LS_S, LS_UPG_S: begin
            if ((snoop_s1_q.cmd == CMD_READ_SHARED) || (snoop_s1_q.cmd == CMD_CLEAN_SHARED)) begin
              s2_d.shared = 1'b1;
              s2_d.change = (hit_state_s1 == LS_E) && (snoop_s1_q.cmd == CMD_READ_SHARED);
              s2_d.next   = s2_d.change ? LS_S : hit_state_s1;
            end else if (cmd_invalidates(snoop_s1_q.cmd)) begin
              s2_d.change = 1'b1;
              s2_d.next   = (hit_state_s1 == LS_UPG_S) ? LS_FILL : LS_I;
            end
          end
          default: begin
          end
        endcase
      end
      s2_d.owner = s2_d.owner || s2_d.supply;
    end else if (hit_s1 && own_cbo_s1) begin
      // Supply this cache's own dirty copy to memory, and drop its copy for a flush or inval
      unique case (hit_state_s1)
        LS_M, LS_O: begin
          if (snoop_s1_q.cmd == CMD_MAKE_INVALID) begin
            s2_d.change = 1'b1;
            s2_d.next   = LS_I;
          end else begin
            s2_d.supply      = 1'b1;
            s2_d.owner       = 1'b1;
            s2_d.change      = 1'b1;
            s2_d.next        = (snoop_s1_q.cmd == CMD_CLEAN_SHARED) ? LS_COPY_O : LS_COPY_I;
            s2_d.final_state = LS_I;
            s2_d.own_clean   = snoop_s1_q.cmd == CMD_CLEAN_SHARED;
          end
        end
        LS_E, LS_S: begin
          s2_d.change = snoop_s1_q.cmd != CMD_CLEAN_SHARED;
          s2_d.next   = s2_d.change ? LS_I : hit_state_s1;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else begin
      s2_q <= s2_d;
    end
  end

  // Kill a command this cache must supply while the supply entry is taken
  assign supply_busy_s2 = wb_sp_supply_busy_i || final_q.valid ||
                          (s3_q.valid && s3_q.supply) ||
                          (s4_q.valid && s4_q.supply && !bus_l1_commit_i.killed);
  assign kill_s2        = s2_q.kill || (s2_q.supply && supply_busy_s2);

  // Answer at T+3 and carry the decision to the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sresp_q <= '0;
      s3_q    <= '0;
      s4_q    <= '0;
    end else begin
      sresp_q.valid  <= s2_q.valid;
      sresp_q.tid    <= s2_q.tid;
      sresp_q.kill   <= s2_q.valid && kill_s2;
      sresp_q.owner  <= s2_q.valid && !kill_s2 && s2_q.owner;
      sresp_q.shared <= s2_q.valid && !kill_s2 && s2_q.shared;
      sresp_q.snarf  <= s2_q.valid && !kill_s2 && s2_q.snarf;

      s3_q.valid       <= s2_q.valid;
      s3_q.held_kill   <= s2_q.kill;
      s3_q.tid         <= s2_q.tid;
      s3_q.line        <= s2_q.line;
      s3_q.way         <= s2_q.way;
      s3_q.change      <= s2_q.valid && !kill_s2 && s2_q.change;
      s3_q.next        <= s2_q.next;
      s3_q.supply      <= s2_q.valid && !kill_s2 && s2_q.supply;
      s3_q.own_clean   <= s2_q.own_clean;
      s3_q.final_state <= s2_q.final_state;

      s4_q <= s3_q;
    end
  end

  assign l1_bus_sresp_o = sresp_q;

  // Report window kills, and other agents' commits that end blocks and reservations
  assign other_commit = bus_l1_commit_i.valid && !bus_l1_commit_i.killed &&
                        (bus_l1_commit_i.src != AgentId);

  always_comb begin
    sp_au_kill_o         = '0;
    sp_au_kill_o.valid   = window_kill_s1;
    sp_au_kill_o.line    = snoop_s1_q.line;
    sp_au_commit_o       = '0;
    sp_au_commit_o.valid = other_commit;
    sp_au_commit_o.line  = bus_l1_commit_i.line;
    sp_au_inval_o        = '0;
    sp_au_inval_o.valid  = bus_l1_commit_i.valid && !bus_l1_commit_i.killed
                        && cmd_invalidates(bus_l1_commit_i.cmd)
                        && ((bus_l1_commit_i.src != AgentId)
                            || (bus_l1_commit_i.cmd == CMD_CLEAN_INVALID)
                            || (bus_l1_commit_i.cmd == CMD_MAKE_INVALID));
    sp_au_inval_o.line   = bus_l1_commit_i.line;
  end

  // Apply the state change at the commit
  assign commit_hit_s4 = s4_q.valid && bus_l1_commit_i.valid && !bus_l1_commit_i.killed &&
                         (bus_l1_commit_i.tid == s4_q.tid);

  always_comb begin
    commit_wr       = '0;
    commit_wr.valid = commit_hit_s4 && s4_q.change;
    commit_wr.set   = set_of_line(s4_q.line);
    commit_wr.way   = s4_q.way;
    commit_wr.state = s4_q.next;
  end

  always_comb begin
    sp_wb_supply_o       = '0;
    sp_wb_supply_o.valid = commit_hit_s4 && s4_q.supply;
    sp_wb_supply_o.line  = s4_q.line;
    sp_wb_supply_o.way   = s4_q.way;
    sp_wb_supply_o.tid   = s4_q.tid;
  end

  // Leave a line clean after this cache's own cbo.clean has copied it to memory. Another
  // cache that answered shared at the commit still holds it, so the line can only be S then.
  assign final_state_s4 = !s4_q.own_clean        ? s4_q.final_state :
                          bus_l1_commit_i.shared ? LS_S : LS_E;

  // Hold the final state until the copy is done and the write port is free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_q <= '0;
    end else if (sp_wb_supply_o.valid) begin
      final_q.valid <= 1'b1;
      final_q.ready <= 1'b0;
      final_q.set   <= set_of_line(sp_wb_supply_o.line);
      final_q.way   <= sp_wb_supply_o.way;
      final_q.state <= final_state_s4;
    end else if (final_q.valid && (final_q.ready || wb_sp_supply_done_i) && !commit_wr.valid) begin
      final_q.valid <= 1'b0;
      final_q.ready <= 1'b0;
    end else if (wb_sp_supply_done_i) begin
      final_q.ready <= 1'b1;
    end
  end

  // Commit changes win the port, the final write of a copy waits for a free cycle
  always_comb begin
    sp_tp_state_wr_o = commit_wr;
    if (!commit_wr.valid && final_q.valid && (final_q.ready || wb_sp_supply_done_i)) begin
      sp_tp_state_wr_o.valid = 1'b1;
      sp_tp_state_wr_o.set   = final_q.set;
      sp_tp_state_wr_o.way   = final_q.way;
      sp_tp_state_wr_o.state = final_q.state;
    end
  end

  // Export the lines in the window that this cache does not kill. A kill for a busy supply entry
  // still counts as in the window, so the pipeline never relies on it.
  always_comb begin
    sp_tp_window_o[0].valid = bus_l1_snoop_i.valid;
    sp_tp_window_o[0].line  = bus_l1_snoop_i.line;
    sp_tp_window_o[1].valid = snoop_s1_q.valid && !kill_s1;
    sp_tp_window_o[1].line  = snoop_s1_q.line;
    sp_tp_window_o[2].valid = s2_q.valid && !s2_q.kill;
    sp_tp_window_o[2].line  = s2_q.line;
    sp_tp_window_o[3].valid = s3_q.valid && !s3_q.held_kill;
    sp_tp_window_o[3].line  = s3_q.line;
    sp_tp_window_o[4].valid = s4_q.valid && !s4_q.held_kill;
    sp_tp_window_o[4].line  = s4_q.line;
  end

endmodule
