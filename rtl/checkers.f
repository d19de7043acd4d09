rtl/checkers/tsd_bus_fabric_bound_pkg.sv
rtl/checkers/tsd_fifo_chk.sv
rtl/checkers/tsd_rr_arb_chk.sv
rtl/checkers/tsd_data_array_chk.sv
rtl/checkers/tsd_lib_binds.sv
rtl/checkers/tsd_bus_fabric_chk.sv
rtl/checkers/tsd_bus_fabric_bind.sv
rtl/checkers/tsd_mshr_file_chk.sv
rtl/checkers/tsd_snoop_pipe_chk.sv
rtl/checkers/tsd_wb_buffer_chk.sv
rtl/checkers/tsd_l1_write_chk.sv
rtl/checkers/tsd_l1_notice_chk.sv
rtl/checkers/tsd_l1_bus_port_chk.sv
rtl/checkers/tsd_mshr_claims_chk.sv
rtl/checkers/tsd_l1_bus_binds.sv
rtl/checkers/tsd_core_port_chk.sv
rtl/checkers/tsd_store_buffer_chk.sv
rtl/checkers/tsd_mshr_waiters_chk.sv
rtl/checkers/tsd_tag_pipe_chk.sv
rtl/checkers/tsd_pipe_binds.sv
rtl/checkers/tsd_l1_maint_chk.sv
rtl/checkers/tsd_l1_walk_hold_chk.sv
rtl/checkers/tsd_l1_maint_bind.sv
rtl/checkers/tsd_atomics_chk.sv
rtl/checkers/tsd_atomics_bind.sv
rtl/checkers/tsd_mem_port_chk.sv
rtl/checkers/tsd_mem_send_chk.sv
rtl/checkers/tsd_slot_rsv_chk.sv
rtl/checkers/tsd_axi_write_chk.sv
rtl/checkers/tsd_mem_port_bind.sv
rtl/checkers/tsd_err_log_chk.sv
rtl/checkers/tsd_maint_chk.sv
rtl/checkers/tsd_apb_regs_chk.sv
rtl/checkers/tsd_apb_regs_bind.sv
