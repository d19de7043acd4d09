+incdir+dv/unit/l1
-f rtl/macros.f
-f rtl/tsd_l1.f
-f rtl/checkers.f
-f dv/coverage/cover.f
dv/tb/tsd_stim_pkg.sv
dv/tb/tsd_merge_pkg.sv
dv/unit/l1/tsd_l1_tb_pkg.sv
dv/unit/l1/tsd_l1_agents_pkg.sv
dv/unit/l1/tsd_l1_commit_pkg.sv
dv/unit/l1/tsd_l1_core_bfm.sv
dv/unit/l1/tsd_l1_bus_model.sv
dv/unit/l1/tsd_l1_tb.sv
