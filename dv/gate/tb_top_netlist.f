-f rtl/macros.f
rtl/tsd_pkg.sv
rtl/l1/tsd_pipe_pkg.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
+incdir+dv/tests
+incdir+dv/model
dv/tb/tsd_stim_pkg.sv
dv/tb/tsd_dv_pkg.sv
dv/tb/tsd_merge_pkg.sv
dv/tb/tsd_regs_dpi_pkg.sv
dv/tb/tsd_regs_dpi.c
dv/bfm/tsd_thread_bfm.sv
dv/bfm/tsd_core_driver.sv
dv/bfm/tsd_axi_slave.sv
dv/bfm/tsd_apb_master.sv
dv/model/tsd_ref_model.sv
dv/tests/tsd_test_runner.sv
dv/tb/tsd_l1_perf_mon.sv
dv/tb/tsd_fabric_mon.sv
dv/tb/tsd_merge_mon.sv
dv/tb/tsd_wait_mon.sv
dv/tb/tsd_tb_top.sv
dv/tb/tsd_tb_c2.sv
dv/tb/tsd_tb_l2_c2.sv
