-f dv/unit/lib/lib_rtl.f
dv/unit/lib/tb_rr_arb.sv
