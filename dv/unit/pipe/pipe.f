-f rtl/macros.f
-f rtl/tsd_l1.f
-f rtl/checkers.f
+incdir+dv/unit/pipe
dv/tb/tsd_stim_pkg.sv
dv/unit/pipe/pipe_mem_pkg.sv
dv/unit/pipe/pipe_mshr_bfm.sv
dv/unit/pipe/pipe_wb_bfm.sv
dv/unit/pipe/pipe_snoop_bfm.sv
dv/unit/pipe/pipe_side_mux.sv
dv/unit/pipe/tb_pipe.sv
