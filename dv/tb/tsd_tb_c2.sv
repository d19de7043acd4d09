// Testbench with 2 cores, bus-only build

module tsd_tb_c2;

  tsd_tb_top #(
      .NumCores(2),
      .Build   (tsd_pkg::BUILD_BUS_ONLY)
  ) u_tb ();

endmodule
