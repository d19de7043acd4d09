rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_l1_bus_pkg.sv
rtl/l1/tsd_pipe_pkg.sv
rtl/l1/tsd_atomics_pkg.sv
rtl/common/tsd_secded_pkg.sv
rtl/common/tsd_ram_sp.sv
rtl/common/tsd_ram_1r1w.sv
rtl/common/tsd_fifo.sv
rtl/common/tsd_rr_arb.sv
rtl/common/tsd_secded_enc.sv
rtl/common/tsd_secded_dec.sv
rtl/l1/tsd_data_array.sv
rtl/l1/tsd_core_port_rsp.sv
rtl/l1/tsd_core_port.sv
rtl/l1/tsd_store_buffer.sv
rtl/l1/tsd_line_state.sv
rtl/l1/tsd_tag_pipe_select.sv
rtl/l1/tsd_tag_pipe_lookup.sv
rtl/l1/tsd_mshr_claims.sv
rtl/l1/tsd_tag_pipe_decide.sv
rtl/l1/tsd_tag_pipe_respond.sv
rtl/l1/tsd_tag_pipe.sv
rtl/l1/tsd_mshr_entry.sv
rtl/l1/tsd_mshr_waiters.sv
rtl/l1/tsd_mshr_atomic.sv
rtl/l1/tsd_mshr_respond.sv
rtl/l1/tsd_mshr_install.sv
rtl/l1/tsd_mshr_file.sv
rtl/l1/tsd_snoop_pipe.sv
rtl/l1/tsd_wb_buffer.sv
rtl/l1/tsd_l1_bus_port.sv
rtl/l1/tsd_atomics_alu.sv
rtl/l1/tsd_atomics_window.sv
rtl/l1/tsd_atomics.sv
rtl/l1/tsd_l1_maint.sv
rtl/l1/tsd_l1.sv
