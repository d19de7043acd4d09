-f dv/unit/lib/lib_rtl.f
dv/tb/tsd_stim_pkg.sv
dv/unit/lib/tb_rr_arb.sv
