// L1 bus port formal harness

module tsd_l1_bus_port_formal
  import tsd_pkg::*;
  import tsd_l1_pkg::*;
  import tsd_l1_bus_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Entry requests, grants and commits from a free environment
  input entry_req_t   [    Mshrs-1:0] mf_req_i,
  input entry_req_t   [WbVictims-1:0] wb_req_i,
  input logic                         grant_i,
  input bus_commit_t                  commit_i,

  // Entry watched while it waits
  input logic [SrcTagW-1:0] watch_index_i
);

  localparam logic [AgentW-1:0] Self = '0;
  localparam int unsigned Entries = BusEntries;

  bus_req_t              l1_bus_req;
  bus_snoop_t            snoop;
  logic                  first_q = 1'b1;
  logic                  check;
  logic [SrcTagW-1:0]    watch_q;
  logic [Entries-1:0]    granted;
  logic [Entries-1:0]    served_q;
  logic                  watch_waits;
  logic                  grant_d1_q;
  logic                  grant_d2_q;
  bus_req_t              req_d1_q;
  bus_req_t              req_d2_q;

  // Grant the request presented two cycles before, as the fabric does
  always_comb begin
    snoop         = '0;
    snoop.valid   = grant_i;
    snoop.src     = Self;
    snoop.src_tag = req_d2_q.src_tag;
    snoop.cmd     = req_d2_q.cmd;
    snoop.line    = req_d2_q.line;
  end

  tsd_l1_bus_port #(
      .AgentId(Self)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .mf_h4_req_i        (mf_req_i),
      .wb_h4_req_i        (wb_req_i),
      .l1_bus_req_o       (l1_bus_req),
      .bus_l1_grant_i     (grant_i),
      .bus_l1_snoop_i     (snoop),
      .bus_l1_commit_i    (commit_i),
      .wb_h4_beat_i       ('0),
      .h4_wb_beat_ready_o (),
      .l1_bus_beat_o      (),
      .bus_l1_beat_ready_i(1'b0),
      .mf_h4_side_req_i   ('0),
      .h4_mf_side_gnt_o   (),
      .wb_h4_side_req_i   ('0),
      .h4_wb_side_gnt_o   (),
      .h4_da_side_req_o   (),
      .da_h4_side_gnt_i   ('0),
      .h4_tp_bank_urgent_o()
  );

  // Start from reset
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  assign check = rst_ni;

  // Grant one request of the L1 at most every third cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_d1_q <= 1'b0;
      grant_d2_q <= 1'b0;
      req_d1_q   <= '0;
      req_d2_q   <= '0;
    end else begin
      grant_d1_q <= grant_i;
      grant_d2_q <= grant_d1_q;
      req_d1_q   <= l1_bus_req;
      req_d2_q   <= req_d1_q;
    end
  end

  always_comb begin
    if (grant_i) begin
      assume (req_d2_q.valid);
      assume (!grant_d1_q && !grant_d2_q);
    end
  end

  // Watch one entry for the whole run
  always_ff @(posedge clk_i) begin
    watch_q <= watch_index_i;
  end

  always_comb begin
    assume (first_q || watch_index_i == watch_q);
    assume (watch_index_i < SrcTagW'(Entries));
  end

  // Record every grant of the L1 while the watched entry waits, also the grant of a request
  // that its entry gave up
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      granted[e] = grant_i && (snoop.src_tag == SrcTagW'(e));
    end
  end

  assign watch_waits = u_dut.entry_want[watch_index_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
    end else begin
      served_q <= watch_waits ? (served_q | granted) : '0;
    end
  end

  // Grant no other entry twice while the watched entry waits
  always_comb begin
    if (check && watch_waits) begin
      assert ((granted & served_q) == '0);
    end
  end

  // Present the entry recorded as current
  always_comb begin
    if (check) begin
      assert (l1_bus_req.valid == u_dut.cur_valid_q);
      assert (!l1_bus_req.valid || (l1_bus_req.src_tag == SrcTagW'(u_dut.cur_idx_q)));
    end
  end

  // Keep the age order antisymmetric. Transitivity is checked in simulation only, because the
  // pick needs no total order for this proof.
  always_comb begin
    if (check) begin
      for (int a = 0; a < Entries; a++) begin
        for (int b = 0; b < Entries; b++) begin
          assert (u_dut.ahead_q[a][b] != ((a == b) || u_dut.ahead_q[b][a]));
        end
      end
    end
  end

  // Keep an entry off the port from its grant until it asks again
  always_comb begin
    if (check) begin
      for (int e = 0; e < Entries; e++) begin
        if (u_dut.retry_q[e]) begin
          assert (!(u_dut.cur_valid_q && (u_dut.cur_idx_q == SrcTagW'(e))));
          assert (!(req_d1_q.valid && (req_d1_q.src_tag == SrcTagW'(e))) || grant_d1_q);
          assert (!(req_d2_q.valid && (req_d2_q.src_tag == SrcTagW'(e))) || grant_d1_q ||
                  grant_d2_q);
        end
      end
    end
  end

  // Keep an entry granted while the watched entry waits behind it and off the port. An entry
  // that gave its request up before the grant goes behind when it asks again. The watched
  // entry asked already in the cycle before.
  always_comb begin
    if (check && watch_waits) begin
      assert ((served_q == '0) || u_dut.asked_q[watch_index_i]);
      assert (!served_q[watch_index_i]);
      for (int e = 0; e < Entries; e++) begin
        if (served_q[e]) begin
          assert (u_dut.ahead_q[watch_index_i][e] ||
                  (!u_dut.asked_q[e] && !u_dut.retry_q[e]));
          assert (!(u_dut.cur_valid_q && (u_dut.cur_idx_q == SrcTagW'(e))));
          assert (!(req_d1_q.valid && (req_d1_q.src_tag == SrcTagW'(e))) || grant_d1_q);
          assert (!(req_d2_q.valid && (req_d2_q.src_tag == SrcTagW'(e))) || grant_d1_q || grant_d2_q);
        end
      end
    end
  end

  // Reach a second grant of the L1 while the watched entry waits
  always_comb begin
    if (check) begin
      cover (watch_waits && (granted != '0) && (served_q != '0));
    end
  end

endmodule
