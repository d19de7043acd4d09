-f rtl/macros.f
-f rtl/tsd_l2.f
-f rtl/checkers.f
-f rtl/checkers_l2.f
-f dv/coverage/cover.f
-f dv/coverage/cover_l2.f
-f dv/tb/tsd_tb_files.f
dv/tb/tsd_rsv_bind_l2.sv
dv/tb/tsd_l2_load_mon.sv
dv/tb/tsd_l2_bank_mon.sv
dv/tb/tsd_tb_l2_binds.sv
dv/tb/tsd_tb_l2_c2.sv
dv/tb/tsd_tb_l2_c3.sv
dv/tb/tsd_tb_l2_c5.sv
dv/tb/tsd_tb_l2_c8.sv
