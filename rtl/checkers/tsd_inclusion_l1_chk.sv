// Inclusion checker, L1 side

module tsd_inclusion_l1_chk
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l2_pkg::*;
  import tsd_inclusion_pkg::*;
#(
    parameter logic [AgentW-1:0] AgentId = '0
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input l1_tag_wr_t                       tag_wr_i,
    input line_state_e [Sets-1:0][Ways-1:0] state_i
);

  logic [TagRowW-1:0] tag_row[Sets];

  // Follow the tag array through its write port
  always @(posedge clk_i) begin
    if (tag_wr_i.valid) tag_row[tag_wr_i.set] = tag_wr_i.row;
  end

  // Publish the lines held in this cycle and hand each new one to its L2 bank
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      clear_core(AgentId);
    end else begin
      for (int set = 0; set < Sets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          logic [LineAddrW-1:0] line;
          bit                   holds;
          line  = {tag_row[set][way*TagW+:TagW], IndexW'(set)};
          holds = holds_data(state_i[set][way]);
          if (holds && (!l1_holds[AgentId][set][way] || (l1_line[AgentId][set][way] != line)))
          begin
            taken[l2_bank_of(line)].push_back('{core: AgentId, line: line});
          end
          l1_holds[AgentId][set][way] = holds;
          l1_line[AgentId][set][way]  = line;
        end
      end
    end
  end

endmodule
