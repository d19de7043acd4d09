rtl/tsd_pkg.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
dv/tb/tsd_stim_pkg.sv
dv/unit/fabric/tb_fabric_pkg.sv
dv/unit/fabric/tb_fabric_agent.sv
dv/unit/fabric/tb_fabric.sv
