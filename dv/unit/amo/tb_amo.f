rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_l1_bus_pkg.sv
rtl/l1/tsd_pipe_pkg.sv
rtl/common/tsd_secded_pkg.sv
rtl/common/tsd_secded_enc.sv
rtl/l1/tsd_atomics_pkg.sv
rtl/l1/tsd_atomics_alu.sv
rtl/l1/tsd_atomics_window.sv
rtl/l1/tsd_atomics.sv
rtl/l1/tsd_mshr_atomic.sv
rtl/checkers/tsd_atomics_chk.sv
rtl/checkers/tsd_atomics_bind.sv
+incdir+dv/unit/amo
dv/tb/tsd_stim_pkg.sv
dv/unit/amo/tb_amo.sv
