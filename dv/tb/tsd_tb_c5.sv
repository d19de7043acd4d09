// Testbench with 5 cores, bus-only build

module tsd_tb_c5;

  tsd_tb_top #(
      .NumCores(5),
      .Build   (tsd_pkg::BUILD_BUS_ONLY)
  ) u_tb ();

endmodule
