// Testbench with 8 cores

module tsd_tb_c8;

  tsd_tb_top #(.NumCores(8)) u_tb ();

endmodule
