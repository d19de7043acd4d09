-f rtl/macros.f
-f rtl/tsd_bus_only.f
dv/gate/tb_top_reset_x.sv
