-f rtl/tsd_l1.f
rtl/common/tsd_reset_sync.sv
rtl/common/tsd_ram_1r1w_mask.sv
rtl/bus/tsd_bus_rr.sv
rtl/bus/tsd_bus_arbiter.sv
rtl/bus/tsd_bus_window.sv
rtl/bus/tsd_bus_order.sv
rtl/bus/tsd_bus_ids.sv
rtl/bus/tsd_bus_beats.sv
rtl/bus/tsd_bus_fabric.sv
rtl/l2/tsd_l2_pkg.sv
rtl/l2/tsd_l2_pick.sv
rtl/l2/tsd_l2_tags.sv
rtl/l2/tsd_l2_data.sv
rtl/mem/tsd_slot_rsv.sv
rtl/l2/tsd_l2_commit.sv
rtl/l2/tsd_l2_lookup.sv
rtl/l2/tsd_l2_hitq.sv
rtl/l2/tsd_l2_mshr_entry.sv
rtl/l2/tsd_l2_mshr.sv
rtl/l2/tsd_l2_walk.sv
rtl/l2/tsd_l2_bank.sv
rtl/l2/tsd_l2_axi.sv
rtl/l2/tsd_l2_mem.sv
rtl/mem/tsd_axi_read.sv
rtl/mem/tsd_axi_write.sv
rtl/mem/tsd_axi_err_log.sv
rtl/l2/tsd_l2.sv
rtl/mem/tsd_err_log.sv
rtl/mem/tsd_maint.sv
rtl/mem/tsd_apb_inj.sv
rtl/mem/tsd_apb_regs.sv
rtl/tsd_top.sv
