-f rtl/macros.f
rtl/tsd_pkg.sv
dv/gate/tb_top_reset_x.sv
