rtl/tsd_pkg.sv
rtl/mem/tsd_err_log.sv
rtl/mem/tsd_maint.sv
rtl/mem/tsd_apb_inj.sv
rtl/mem/tsd_apb_regs.sv
rtl/checkers/tsd_err_log_chk.sv
rtl/checkers/tsd_maint_chk.sv
rtl/checkers/tsd_apb_regs_chk.sv
rtl/checkers/tsd_apb_regs_bind.sv
rtl/checkers/tsd_bus_fabric_bound_pkg.sv
dv/tb/tsd_dv_pkg.sv
dv/tb/tsd_regs_dpi_pkg.sv
dv/tb/tsd_regs_dpi.c
dv/bfm/tsd_apb_master.sv
dv/unit/mem/tb_apb_regs.sv
