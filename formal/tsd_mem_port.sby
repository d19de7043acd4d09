[tasks]
reach
safety
bmc
progress
reserve

[options]
reach: mode cover
reach: depth 18
reach: vcd off
safety: mode prove
safety: depth 6
bmc: mode bmc
bmc: depth 15
progress: mode prove
progress: depth 6
reserve: mode prove
reserve: depth 6
multiclock off

[engines]
reach: smtbmc bitwuzla
safety: smtbmc bitwuzla
bmc: abc bmc3
progress: smtbmc bitwuzla
reserve: smtbmc bitwuzla

[script]
reach: read_slang --blackboxed-module fakeregfile_64x64 -f files.f --top tsd_mem_port_formal
safety: read_slang -G EndToEnd=0 --blackboxed-module fakeregfile_64x64 -f files.f --top tsd_mem_port_formal
progress: read_slang -G EndToEnd=0 -G Progress=1 --blackboxed-module fakeregfile_64x64 -f files.f --top tsd_mem_port_formal
reserve: read_slang -G EndToEnd=0 -G Reserve=1 --blackboxed-module fakeregfile_64x64 -f files.f --top tsd_mem_port_formal
bmc: read_slang --blackboxed-module fakeregfile_64x64 -f files.f --top tsd_mem_port_formal
cutpoint -blackbox
prep -top tsd_mem_port_formal

[file files.f]
tsd_pkg.sv
tsd_fifo.sv
tsd_ram_1r1w.sv
fakeregfile_64x64.sv
tsd_axi_read.sv
tsd_axi_write.sv
tsd_axi_err_log.sv
tsd_slot_rsv.sv
tsd_mem_send.sv
tsd_mem_port.sv
tsd_mem_port_formal.sv

[files]
rtl/tsd_pkg.sv
rtl/common/tsd_fifo.sv
rtl/common/tsd_ram_1r1w.sv
rtl/macros/fakeregfile_64x64.sv
rtl/mem/tsd_axi_read.sv
rtl/mem/tsd_axi_write.sv
rtl/mem/tsd_axi_err_log.sv
rtl/mem/tsd_slot_rsv.sv
rtl/mem/tsd_mem_send.sv
rtl/mem/tsd_mem_port.sv
formal/tsd_mem_port_formal.sv
