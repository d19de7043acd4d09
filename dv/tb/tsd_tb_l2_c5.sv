// Testbench with 5 cores, L2 build

module tsd_tb_l2_c5;

  tsd_tb_top #(
      .NumCores(5),
      .Build   (tsd_pkg::BUILD_L2)
  ) u_tb ();

endmodule
