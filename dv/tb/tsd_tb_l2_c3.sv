// Testbench with 3 cores, L2 build

module tsd_tb_l2_c3;

  tsd_tb_top #(
      .NumCores(3),
      .Build   (tsd_pkg::BUILD_L2)
  ) u_tb ();

endmodule
