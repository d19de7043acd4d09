// CBO install on a notice line monitor

module tsd_cbo_notice_mon
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
  import tsd_dv_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic        [    AgentW-1:0] agent_i,
    // Only a few fields of each entry are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_entry_t [     Mshrs-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input l1_install_t                  install_i
);

  logic                 on_notice;
  logic [LineAddrW-1:0] notice_holder;

  // Find a CBO's install whose line another valid MSHR carries as its notice
  always_comb begin
    on_notice     = 1'b0;
    notice_holder = '0;
    if (install_i.valid && req_is_cbo(entry_i[install_i.idx].req)) begin
      for (int i = 0; i < Mshrs; i++) begin
        if ((i != int'(install_i.idx)) && entry_i[i].valid && entry_i[i].notice_valid &&
            (entry_i[i].notice_line == install_i.line)) begin
          on_notice     = 1'b1;
          notice_holder = entry_i[i].line;
        end
      end
    end
  end

  // Count the cycles per L1
  always @(posedge clk_i) begin
    if (rst_ni && on_notice) begin
      cbo_notice_installs[agent_i]++;
      note($sformatf("L1 %0d: %s MSHR %0d installs line 0x%0x, the notice of the miss on 0x%0x",
                     agent_i, entry_i[install_i.idx].req.name(), install_i.idx, install_i.line,
                     notice_holder));
    end
  end

endmodule
