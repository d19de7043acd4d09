-f rtl/tsd_l1.f
rtl/common/tsd_reset_sync.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_order.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
rtl/mem/tsd_axi_read.sv
rtl/mem/tsd_axi_write.sv
rtl/mem/tsd_axi_err_log.sv
rtl/mem/tsd_slot_rsv.sv
rtl/mem/tsd_mem_send.sv
rtl/mem/tsd_mem_port.sv
rtl/mem/tsd_err_log.sv
rtl/mem/tsd_maint.sv
rtl/mem/tsd_apb_inj.sv
rtl/mem/tsd_apb_regs.sv
rtl/tsd_top.sv
