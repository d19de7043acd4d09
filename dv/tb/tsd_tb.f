-f rtl/macros.f
-f rtl/tsd_bus_only.f
-f rtl/checkers.f
-f dv/coverage/cover.f
-f dv/tb/tsd_tb_files.f
dv/tb/tsd_rsv_bind.sv
dv/tb/tsd_tb_c2.sv
dv/tb/tsd_tb_c3.sv
dv/tb/tsd_tb_c5.sv
dv/tb/tsd_tb_c8.sv
