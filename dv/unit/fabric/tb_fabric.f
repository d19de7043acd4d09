rtl/tsd_pkg.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_order.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
rtl/checkers/tsd_bus_fabric_chk.sv
rtl/checkers/tsd_bus_fabric_bind.sv
dv/tb/tsd_stim_pkg.sv
dv/unit/fabric/tb_fabric_pkg.sv
dv/unit/fabric/tb_fabric_agent.sv
dv/unit/fabric/tb_fabric.sv
