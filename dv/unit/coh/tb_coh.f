+incdir+dv/unit/coh
rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_l1_bus_pkg.sv
rtl/l1/tsd_pipe_pkg.sv
rtl/l1/tsd_atomics_pkg.sv
rtl/common/tsd_ram_1r1w.sv
rtl/common/tsd_rr_arb.sv
rtl/macros/fakeregfile_128x64.sv
rtl/l1/tsd_mshr_entry.sv
rtl/l1/tsd_mshr_atomic.sv
rtl/l1/tsd_mshr_respond.sv
rtl/l1/tsd_mshr_install.sv
rtl/l1/tsd_mshr_file.sv
rtl/l1/tsd_snoop_pipe.sv
rtl/l1/tsd_wb_buffer.sv
rtl/l1/tsd_l1_bus_port.sv
rtl/checkers/tsd_mshr_file_chk.sv
rtl/checkers/tsd_snoop_pipe_chk.sv
rtl/checkers/tsd_wb_buffer_chk.sv
rtl/checkers/tsd_l1_bus_port_chk.sv
rtl/checkers/tsd_l1_bus_binds.sv
dv/tb/tsd_stim_pkg.sv
dv/unit/coh/tb_coh.sv
