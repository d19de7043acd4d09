// L1 bus port request order checker

module tsd_l1_bus_port_chk
  import tsd_pkg::*;
  import tsd_l1_bus_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input entry_req_t [BusEntries-1:0] entry_req_i,
    input logic                        bus_l1_grant_i,
    // Only the source tag of the broadcast is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input bus_snoop_t                  bus_l1_snoop_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [BusEntries-1:0]                 waiting;
  logic [BusEntries-1:0]                 granted;
  logic [BusEntries-1:0][BusEntries-1:0] served_q;

  // Take a grant of an entry that still asks, and an entry that asks without its grant
  always_comb begin
    for (int e = 0; e < BusEntries; e++) begin
      granted[e] = bus_l1_grant_i && (bus_l1_snoop_i.src_tag == SrcTagW'(e))
                && entry_req_i[e].valid;
      waiting[e] = entry_req_i[e].valid && !granted[e];
    end
  end

  // Record the entries granted while each entry waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      for (int w = 0; w < BusEntries; w++) begin
        served_q[w] <= waiting[w] ? (served_q[w] | granted) : '0;
      end
    end
  end

  // Grant every other entry at most once while an entry waits, so a waiting request or retry is
  // presented within BusEntries - 1 grants of its L1
  for (genvar w = 0; w < BusEntries; w++) begin : gen_waiter
    a_served_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[w] |-> (granted & served_q[w]) == '0)
    else $error("tsd_l1_bus_port_chk: an entry was granted twice while entry %0d waited", w);
  end

endmodule
