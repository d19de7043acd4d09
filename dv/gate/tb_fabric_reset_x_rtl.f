rtl/tsd_pkg.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_order.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
dv/gate/tb_fabric_reset_x.sv
