// Simulation model of fakeram_256x64

module fakeram_256x64 (
  input  logic         clk,
  input  logic         ce_in,
  input  logic         we_in,
  input  logic [7:0]   addr_in,
  input  logic [63:0]  wd_in,
  output logic [63:0]  rd_out
);

  logic [63:0] mem[256];

  // Read or write one whole row per enabled edge
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end
  end

  // Drive the addressed row after a read. The output is unknown after a write, so a user
  // that samples it without a read in the cycle before sees X.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
