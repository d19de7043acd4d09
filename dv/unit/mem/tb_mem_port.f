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
rtl/checkers/tsd_fifo_chk.sv
rtl/checkers/tsd_mem_port_chk.sv
rtl/checkers/tsd_mem_send_chk.sv
rtl/checkers/tsd_slot_rsv_chk.sv
rtl/checkers/tsd_axi_write_chk.sv
rtl/checkers/tsd_mem_port_bind.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
dv/tb/tsd_stim_pkg.sv
dv/tb/tsd_dv_pkg.sv
dv/bfm/tsd_axi_slave.sv
dv/unit/mem/tb_mem_port.sv
