-f dv/unit/lib/lib_rtl.f
dv/unit/lib/tb_fifo_lane.sv
dv/unit/lib/tb_fifo.sv
