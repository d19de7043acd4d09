[tasks]
reach
safety
one_line
retry
retry_three three_retry
retry_three_ci three_retry
progress_two
progress_two_mem two_mem
progress_two_mem_ci two_mem
progress_three_mem three_mem
progress_three_mem_ci three_mem
line_order order
line_order_reach order

[options]
reach: mode cover
reach: depth 14
safety: mode prove
safety: depth 8
one_line: mode prove
one_line: depth 8
retry: mode bmc
retry: depth 30
retry_three: mode bmc
retry_three: depth 30
retry_three_ci: mode bmc
retry_three_ci: depth 27
progress_two: mode bmc
progress_two: depth 30
progress_two_mem: mode bmc
progress_two_mem: depth 30
progress_two_mem_ci: mode bmc
progress_two_mem_ci: depth 20
progress_three_mem: mode bmc
progress_three_mem: depth 29
progress_three_mem_ci: mode bmc
progress_three_mem_ci: depth 20
line_order: mode bmc
line_order: depth 30
line_order_reach: mode cover
line_order_reach: depth 18
multiclock off

[engines]
reach: smtbmc bitwuzla
safety: smtbmc bitwuzla
one_line: smtbmc bitwuzla
retry: abc bmc3
retry_three: abc bmc3
retry_three_ci: abc bmc3
progress_two: abc bmc3
progress_two_mem: abc bmc3
progress_two_mem_ci: abc bmc3
progress_three_mem: abc bmc3
progress_three_mem_ci: abc bmc3
line_order: abc bmc3
line_order_reach: smtbmc bitwuzla

[script]
reach: read_slang -f files.f --top tsd_bus_fabric_formal
safety: read_slang -f files.f --top tsd_bus_fabric_formal
one_line: read_slang -G OneLine=1 -f files.f --top tsd_bus_fabric_formal
retry: read_slang -G Retry=1 -f files.f --top tsd_bus_fabric_formal
three_retry: read_slang -G NumCores=3 -G Retry=1 -G LineBits=2 -G DataBits=1 -f files.f --top tsd_bus_fabric_formal
progress_two: read_slang -G Progress=1 -G MemRequests=0 -f files.f --top tsd_bus_fabric_formal
two_mem: read_slang -G Progress=1 -f files.f --top tsd_bus_fabric_formal
three_mem: read_slang -G NumCores=3 -G Progress=1 -G LineBits=2 -G DataBits=1 -f files.f --top tsd_bus_fabric_formal
order: read_slang -G NumCores=3 -G LineOrder=1 -G LineBits=1 -G DataBits=1 -f files.f --top tsd_bus_fabric_formal
prep -top tsd_bus_fabric_formal

[file files.f]
tsd_pkg.sv
tsd_bus_fabric_bound_pkg.sv
tsd_bus_rr.sv
tsd_bus_arbiter.sv
tsd_bus_window.sv
tsd_bus_order.sv
tsd_bus_ids.sv
tsd_bus_beats.sv
tsd_bus_fabric.sv
tsd_bus_fabric_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_order.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
formal/tsd_bus_fabric_formal.sv
