// Testbench with 2 cores

module tsd_tb_c2;

  tsd_tb_top #(.NumCores(2)) u_tb ();

endmodule
