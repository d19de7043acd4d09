[tasks]
reach
safety
retry
retry_five
progress_two
progress_three

[options]
reach: mode cover
reach: depth 14
safety: mode prove
safety: depth 8
retry: mode bmc
retry: depth 30
retry_five: mode bmc
retry_five: depth 30
progress_two: mode bmc
progress_two: depth 30
progress_three: mode bmc
progress_three: depth 30
multiclock off

[engines]
reach: smtbmc bitwuzla
safety: smtbmc bitwuzla
retry: abc bmc3
retry_five: abc bmc3
progress_two: abc bmc3
progress_three: abc bmc3

[script]
reach: read_slang -f files.f --top tsd_bus_fabric_formal
safety: read_slang -f files.f --top tsd_bus_fabric_formal
retry: read_slang -G Retry=1 -G RetryStep=5 -f files.f --top tsd_bus_fabric_formal
retry_five: read_slang -G Retry=1 -G RetryStep=5 -f files.f --top tsd_bus_fabric_formal
progress_two: read_slang -G Progress=1 -G MemRequests=0 -G ProgressMax=11 -f files.f --top tsd_bus_fabric_formal
progress_three: read_slang -G Progress=1 -G ProgressMax=11 -f files.f --top tsd_bus_fabric_formal
prep -top tsd_bus_fabric_formal

[file files.f]
tsd_pkg.sv
tsd_bus_rr.sv
tsd_bus_arbiter.sv
tsd_bus_window.sv
tsd_bus_ids.sv
tsd_bus_beats.sv
tsd_bus_fabric.sv
tsd_bus_fabric_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
formal/tsd_bus_fabric_formal.sv
