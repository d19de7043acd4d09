[tasks]
order
reach

[options]
order: mode bmc
order: depth 20
reach: mode cover
reach: depth 16
multiclock off

[engines]
order: abc bmc3
reach: smtbmc bitwuzla

[script]
read_slang -f files.f --top tsd_l1_bus_port_formal
prep -top tsd_l1_bus_port_formal

[file files.f]
tsd_pkg.sv
tsd_l1_pkg.sv
tsd_l1_bus_pkg.sv
tsd_rr_arb.sv
tsd_l1_bus_port.sv
tsd_l1_bus_port_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_l1_bus_pkg.sv
rtl/common/tsd_rr_arb.sv
rtl/l1/tsd_l1_bus_port.sv
formal/tsd_l1_bus_port_formal.sv
