// Bus fabric cover points

module tsd_bus_fabric_cover
  import tsd_pkg::*;
#(
  parameter int unsigned NumCores = 8
) (
  // Cover points read only a few fields of each struct
  /* verilator lint_off UNUSEDSIGNAL */
  input logic                       clk_i,
  input logic                       rst_ni,
  input bus_beat_t  [NumCores-1:0]  l1_bus_beat_i,
  input bus_beat_t                  mem_bus_beat_i,
  input bus_sresp_t [NumCores-1:0]  l1_bus_sresp_i,
  input bus_sresp_t                 mem_bus_sresp_i,
  input bus_snoop_t                 bus_snoop_o,
  input bus_commit_t                bus_commit_o,
  input bus_cmpl_t                  bus_cmpl_o,
  input logic                       ids_avail_i,
  input logic       [NumCores:0]    granted_i,
  input logic       [NumCores:0]    aged_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic [$clog2(NumCores + 2)-1:0] beat_sources;
  logic [$clog2(NumCores + 2)-1:0] killers;
  logic                            rst_q;
  logic                            beats_q;

  // Count the sources offering a beat and the agents killing one answer
  always_comb begin
    beat_sources = $bits(beat_sources)'(mem_bus_beat_i.valid);
    killers      = $bits(killers)'(mem_bus_sresp_i.valid && mem_bus_sresp_i.kill);
    for (int unsigned c = 0; c < NumCores; c++) begin
      beat_sources = beat_sources + $bits(beat_sources)'(l1_bus_beat_i[c].valid);
      killers      = killers + $bits(killers)'(l1_bus_sresp_i[c].valid && l1_bus_sresp_i[c].kill);
    end
  end

  // Remember whether a beat was offered in the cycle before a reset
  always_ff @(posedge clk_i) begin
    rst_q   <= rst_ni;
    beats_q <= rst_ni && (beat_sources != '0);
  end

  reset_with_beats_in_flight: cover property (@(posedge clk_i) !rst_ni && rst_q && beats_q);
  all_ids_busy: cover property (@(posedge clk_i) rst_ni && !ids_avail_i);
  aged_requester_wins: cover property (@(posedge clk_i) rst_ni && ((granted_i & aged_i) != '0));
  back_invalidate_wins: cover property (@(posedge clk_i) rst_ni && bus_snoop_o.valid
                                       && (bus_snoop_o.cmd == CMD_BACK_INVALIDATE));
  every_source_offers_beat: cover property (@(posedge clk_i) rst_ni
                                           && (beat_sources == $bits(beat_sources)'(NumCores + 1)));
  completion_every_cycle: cover property (@(posedge clk_i) rst_ni && bus_cmpl_o.valid
                                         ##1 bus_cmpl_o.valid ##1 bus_cmpl_o.valid);
  memory_side_kill: cover property (@(posedge clk_i) rst_ni && mem_bus_sresp_i.valid
                                   && mem_bus_sresp_i.kill);
  two_agents_kill: cover property (@(posedge clk_i) rst_ni && (killers >= 2));
  commit_killed: cover property (@(posedge clk_i) rst_ni && bus_commit_o.valid
                                && bus_commit_o.killed);

endmodule
