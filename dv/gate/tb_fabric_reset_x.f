rtl/tsd_pkg.sv
dv/gate/tb_fabric_reset_x.sv
