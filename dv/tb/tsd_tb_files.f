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
dv/tb/tsd_l1_perf_mon.sv
dv/tb/tsd_fabric_mon.sv
dv/tb/tsd_hot_line_mon.sv
dv/tb/tsd_walk_mon.sv
dv/tb/tsd_walk_trace.sv
dv/tb/tsd_bound_mon.sv
dv/tb/tsd_merge_mon.sv
dv/tb/tsd_wait_mon.sv
dv/tb/tsd_line_trace_mon.sv
dv/tb/tsd_lr_passed_mon.sv
dv/tb/tsd_cbo_notice_mon.sv
dv/tb/tsd_amo_drop_mon.sv
dv/tb/tsd_tb_binds.sv
dv/tests/tsd_test_runner.sv
dv/tb/tsd_tb_top.sv
