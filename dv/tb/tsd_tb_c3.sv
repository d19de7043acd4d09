// Testbench with 3 cores, bus-only build

module tsd_tb_c3;

  tsd_tb_top #(
      .NumCores(3),
      .Build   (tsd_pkg::BUILD_BUS_ONLY)
  ) u_tb ();

endmodule
