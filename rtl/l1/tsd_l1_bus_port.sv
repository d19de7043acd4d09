// L1 bus agent port

module tsd_l1_bus_port
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
#(
  parameter logic [AgentW-1:0] AgentId = '0
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Requests from MSHRs and victim entries
  input  entry_req_t   [Mshrs-1:0]             mf_h4_req_i,
  input  entry_req_t   [WbVictims-1:0]         wb_h4_req_i,
  output bus_req_t                             l1_bus_req_o,
  input  logic                                 bus_l1_grant_i,
  // Only the source tag of the broadcast is read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  bus_snoop_t                           bus_l1_snoop_i,
  // Only the source and tag of a commit, and whether it was killed, are read here
  input  bus_commit_t                          bus_l1_commit_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Response beats from the writeback buffer
  input  bus_beat_t                            wb_h4_beat_i,
  output logic                                 h4_wb_beat_ready_o,
  output bus_beat_t                            l1_bus_beat_o,
  input  logic                                 bus_l1_beat_ready_i,

  // Side-port users
  input  da_side_req_t [Banks-1:0]             mf_h4_side_req_i,
  output logic         [Banks-1:0]             h4_mf_side_gnt_o,
  input  da_side_req_t [Banks-1:0]             wb_h4_side_req_i,
  output logic         [Banks-1:0]             h4_wb_side_gnt_o,

  // Data array side ports
  output da_side_req_t [Banks-1:0]             h4_da_side_req_o,
  input  logic         [Banks-1:0]             da_h4_side_gnt_i,
  output logic         [Banks-1:0]             h4_tp_bank_urgent_o
);

  localparam int unsigned EntryW = $clog2(BusEntries);

  entry_req_t [BusEntries-1:0] entry_req;
  logic       [BusEntries-1:0] entry_want;
  logic       [BusEntries-1:0] entry_taken;
  logic       [BusEntries-1:0] entry_new;
  logic       [BusEntries-1:0] entry_pick;
  logic       [BusEntries-1:0] own_commit;
  logic       [BusEntries-1:0] asked_q;
  logic       [BusEntries-1:0] retry_q;
  logic       [BusEntries-1:0] retry_d;
  logic       [BusEntries-1:0][BusEntries-1:0] ahead_q;
  logic       [BusEntries-1:0][BusEntries-1:0] ahead_d;
  logic       [BusEntries-1:0][BusEntries-1:0] ahead_pick;
  logic                        age_en;
  logic       [EntryW-1:0]     pick_idx;
  logic       [EntryW-1:0]     next_idx;
  logic                        next_valid;
  logic                        keep;
  logic                        cur_valid_q;
  logic       [EntryW-1:0]     cur_idx_q;
  bus_req_t                    req_q;
  bus_req_t                    req_d;

  logic       [Banks-1:0]      pick_wb;
  logic       [Banks-1:0]      prio_wb_q;
  logic       [Banks-1:0]      hold_q;
  logic       [Banks-1:0]      hold_wb_q;
  logic       [Banks-1:0][WaitW-1:0] wait_q;
  logic       [Banks-1:0]      urgent_q;

  // Source tags follow the entry order: MSHRs first, then victims
  assign entry_req = {wb_h4_req_i, mf_h4_req_i};

  // Mask the entry granted in this cycle, whose request drops only in the next
  always_comb begin
    for (int e = 0; e < BusEntries; e++) begin
      entry_taken[e] = entry_req[e].valid && bus_l1_grant_i &&
                       (bus_l1_snoop_i.src_tag == SrcTagW'(e));
      entry_want[e]  = entry_req[e].valid && !entry_taken[e];
      own_commit[e]  = bus_l1_commit_i.valid && (bus_l1_commit_i.src == AgentId) &&
                       (bus_l1_commit_i.src_tag == SrcTagW'(e));
    end
  end

  // Tell a new request from the retry of a killed one. A request given up before its grant
  // counts as new when it asks again, so it cannot come back ahead of the entries that waited.
  always_comb begin
    for (int e = 0; e < BusEntries; e++) begin
      entry_new[e] = entry_req[e].valid && !asked_q[e] && !retry_q[e];
      if (entry_taken[e]) begin
        retry_d[e] = 1'b1;
      end else if (entry_req[e].valid || (own_commit[e] && !bus_l1_commit_i.killed)) begin
        retry_d[e] = 1'b0;
      end else begin
        retry_d[e] = retry_q[e];
      end
    end
  end

  // Send a new request behind every other entry, and the granted entry behind those too. A
  // request that starts in the grant cycle already waits, so it must stay ahead of the granted
  // entry's retry. New requests of one cycle keep their order among themselves.
  assign age_en = (entry_taken | entry_new) != '0;

  always_comb begin
    for (int a = 0; a < BusEntries; a++) begin
      for (int b = 0; b < BusEntries; b++) begin
        if (a == b) begin
          ahead_d[a][b] = 1'b0;
        end else if (entry_taken[a] || entry_taken[b]) begin
          ahead_d[a][b] = entry_taken[b];
        end else if (entry_new[a] != entry_new[b]) begin
          ahead_d[a][b] = entry_new[b];
        end else begin
          ahead_d[a][b] = ahead_q[a][b];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < BusEntries; a++) begin
        for (int b = 0; b < BusEntries; b++) begin
          ahead_q[a][b] <= (a < b);
        end
      end
    end else if (age_en) begin
      ahead_q <= ahead_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q <= '0;
      retry_q <= '0;
    end else begin
      for (int e = 0; e < BusEntries; e++) begin
        asked_q[e] <= entry_req[e].valid;
        retry_q[e] <= retry_d[e];
      end
    end
  end

  // Keep the presented entry until its grant
  always_comb begin
    keep = 1'b0;
    for (int e = 0; e < BusEntries; e++) begin
      if (cur_idx_q == EntryW'(e)) begin
        keep = cur_valid_q && entry_want[e];
      end
    end
  end

  // Else pick the entry that no other asking entry is ahead of. The order is taken with this
  // cycle's new requests already behind, so a new request never passes one that waits. The
  // granted entry does not ask, so its move is left out of this path.
  always_comb begin
    for (int a = 0; a < BusEntries; a++) begin
      for (int b = 0; b < BusEntries; b++) begin
        ahead_pick[a][b] = (entry_new[a] != entry_new[b]) ? entry_new[b] : ahead_q[a][b];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < BusEntries; e++) begin
      entry_pick[e] = entry_want[e];
      for (int o = 0; o < BusEntries; o++) begin
        if (entry_want[o] && ahead_pick[o][e]) begin
          entry_pick[e] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pick_idx = '0;
    for (int e = 0; e < BusEntries; e++) begin
      if (entry_pick[e]) begin
        pick_idx = EntryW'(e);
      end
    end
  end

  assign next_idx   = keep ? cur_idx_q : pick_idx;
  assign next_valid = keep || (entry_pick != '0);

  always_comb begin
    req_d         = '0;
    req_d.valid   = next_valid;
    req_d.src_tag = SrcTagW'(next_idx);
    for (int e = 0; e < BusEntries; e++) begin
      if (next_idx == EntryW'(e)) begin
        req_d.cmd          = entry_req[e].cmd;
        req_d.line         = entry_req[e].line;
        req_d.victim_valid = entry_req[e].victim_valid;
        req_d.victim_line  = entry_req[e].victim_line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_idx_q   <= '0;
      req_q       <= '0;
    end else begin
      cur_valid_q <= next_valid;
      if (next_valid) begin
        cur_idx_q <= next_idx;
      end
      req_q <= req_d;
    end
  end

  assign l1_bus_req_o = req_q;

  // Pass the beat source through
  assign l1_bus_beat_o      = wb_h4_beat_i;
  assign h4_wb_beat_ready_o = bus_l1_beat_ready_i;

  // Share each bank side port between the MSHRs and the writeback buffer. A refused request
  // is held until its grant, so the user chosen stays chosen.
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    assign pick_wb[b] = hold_q[b] ? hold_wb_q[b] :
                        (wb_h4_side_req_i[b].valid &&
                         (!mf_h4_side_req_i[b].valid || prio_wb_q[b]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[b]    <= 1'b0;
        hold_wb_q[b] <= 1'b0;
      end else begin
        hold_q[b]    <= h4_da_side_req_o[b].valid && !da_h4_side_gnt_i[b];
        hold_wb_q[b] <= pick_wb[b];
      end
    end

    assign h4_da_side_req_o[b] = pick_wb[b] ? wb_h4_side_req_i[b] : mf_h4_side_req_i[b];
    assign h4_wb_side_gnt_o[b] = pick_wb[b] && da_h4_side_gnt_i[b];
    assign h4_mf_side_gnt_o[b] = !pick_wb[b] && mf_h4_side_req_i[b].valid &&
                                 da_h4_side_gnt_i[b];

    // Alternate when both users wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prio_wb_q[b] <= 1'b0;
      end else if (da_h4_side_gnt_i[b] && wb_h4_side_req_i[b].valid &&
                   mf_h4_side_req_i[b].valid) begin
        prio_wb_q[b] <= !pick_wb[b];
      end
    end

    // Count the cycles a side access waits for its bank
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[b]   <= '0;
        urgent_q[b] <= 1'b0;
      end else begin
        if (!h4_da_side_req_o[b].valid || da_h4_side_gnt_i[b]) begin
          wait_q[b] <= '0;
        end else if (wait_q[b] != WaitW'(WaitLimit)) begin
          wait_q[b] <= wait_q[b] + 1'b1;
        end
        urgent_q[b] <= h4_da_side_req_o[b].valid && !da_h4_side_gnt_i[b] &&
                       (wait_q[b] >= WaitW'(WaitLimit - 1));
      end
    end
  end

  assign h4_tp_bank_urgent_o = urgent_q;

endmodule
