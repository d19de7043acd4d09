-f dv/unit/lib/lib_rtl.f
dv/tb/tsd_stim_pkg.sv
dv/unit/lib/tb_ram_sp_lane.sv
dv/unit/lib/tb_ram_1r1w_lane.sv
dv/unit/lib/tb_ram.sv
