// Testbench with 8 cores, bus-only build

module tsd_tb_c8;

  tsd_tb_top #(
      .NumCores(8),
      .Build   (tsd_pkg::BUILD_BUS_ONLY)
  ) u_tb ();

endmodule
