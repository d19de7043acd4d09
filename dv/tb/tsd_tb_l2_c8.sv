// Testbench with 8 cores, L2 build

module tsd_tb_l2_c8;

  tsd_tb_top #(
      .NumCores(8),
      .Build   (tsd_pkg::BUILD_L2)
  ) u_tb ();

endmodule
