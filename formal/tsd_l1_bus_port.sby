[tasks]
order
reach

[options]
order: mode prove
order: depth 4
reach: mode cover
reach: depth 16
multiclock off

[engines]
order: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -f files.f --top tsd_l1_bus_port_formal
prep -top tsd_l1_bus_port_formal

[file files.f]
tsd_pkg.sv
tsd_l1_pkg.sv
tsd_l1_bus_pkg.sv
tsd_l1_bus_port.sv
tsd_l1_bus_port_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/l1/tsd_l1_bus_pkg.sv
rtl/l1/tsd_l1_bus_port.sv
formal/tsd_l1_bus_port_formal.sv
