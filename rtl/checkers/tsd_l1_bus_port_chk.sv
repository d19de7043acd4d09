// L1 bus port request order checker

module tsd_l1_bus_port_chk
  import tsd_pkg::*;
  import tsd_l1_bus_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input entry_req_t [BusEntries-1:0]            entry_req_i,
    input logic                                   bus_l1_grant_i,
    // Only the source tag of the broadcast is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input bus_snoop_t                             bus_l1_snoop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input bus_req_t                               l1_bus_req_i,
    input logic [BusEntries-1:0][BusEntries-1:0]  ahead_q_i,
    input logic [BusEntries-1:0]                  asked_q_i,
    input logic [BusEntries-1:0]                  retry_q_i,
    input logic                                   cur_valid_q_i,
    input logic [$clog2(BusEntries)-1:0]          cur_idx_q_i
);

  localparam int unsigned EntryW = $clog2(BusEntries);

  logic [BusEntries-1:0]                 waiting;
  logic [BusEntries-1:0]                 granted;
  logic [BusEntries-1:0][BusEntries-1:0] served_q;

  // Take every grant of a source tag, also one of a request its entry gave up, and an entry
  // that asks without its grant
  always_comb begin
    for (int e = 0; e < BusEntries; e++) begin
      granted[e] = bus_l1_grant_i && (bus_l1_snoop_i.src_tag == SrcTagW'(e));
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

  function automatic logic total_order(input logic [BusEntries-1:0][BusEntries-1:0] ahead);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < BusEntries; a++) begin
      for (int b = 0; b < BusEntries; b++) begin
        if (ahead[a][b] == ((a == b) || ahead[b][a])) begin
          ok = 1'b0;
        end
        for (int c = 0; c < BusEntries; c++) begin
          if (ahead[a][b] && ahead[b][c] && !ahead[a][c]) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  // Keep the age order a total order
  a_age_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_order(ahead_q_i))
  else $error("tsd_l1_bus_port_chk: the age order is not a total order");

  // Present the entry recorded as current
  a_present_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (l1_bus_req_i.valid == cur_valid_q_i) &&
    (!cur_valid_q_i || (l1_bus_req_i.src_tag == SrcTagW'(cur_idx_q_i))))
  else $error("tsd_l1_bus_port_chk: the presented request is not the current entry");

  for (genvar e = 0; e < BusEntries; e++) begin : gen_entry
    // Keep an entry off the port from its grant until it asks again
    a_retry_off_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_q_i[e] |-> !(cur_valid_q_i && (cur_idx_q_i == EntryW'(e))))
    else $error("tsd_l1_bus_port_chk: entry %0d is presented again before it asks", e);
  end

  // Grant every other entry at most once while an entry waits, so a waiting request or retry is
  // presented within BusEntries - 1 grants of its L1. An entry granted meanwhile stays behind
  // the waiting one and off the port, or asks anew and goes behind then.
  for (genvar w = 0; w < BusEntries; w++) begin : gen_waiter
    a_served_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[w] |-> (granted & served_q[w]) == '0)
    else $error("tsd_l1_bus_port_chk: an entry was granted twice while entry %0d waited", w);

    a_waiter_asked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting[w] && (served_q[w] != '0) |-> asked_q_i[w])
    else $error("tsd_l1_bus_port_chk: entry %0d has grants recorded before it asked", w);

    for (genvar e = 0; e < BusEntries; e++) begin : gen_served
      a_served_behind :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting[w] && served_q[w][e] |->
          (ahead_q_i[w][e] || (!asked_q_i[e] && !retry_q_i[e])) &&
          !(cur_valid_q_i && (cur_idx_q_i == EntryW'(e))))
      else $error("tsd_l1_bus_port_chk: entry %0d granted while entry %0d waited is ahead of it",
                  e, w);
    end
  end

endmodule
