// Testbench with 2 cores, L2 build

module tsd_tb_l2_c2;

  tsd_tb_top #(
      .NumCores(2),
      .Build   (tsd_pkg::BUILD_L2)
  ) u_tb ();

endmodule
