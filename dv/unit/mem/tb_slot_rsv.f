rtl/tsd_pkg.sv
rtl/mem/tsd_slot_rsv.sv
rtl/checkers/tsd_slot_rsv_chk.sv
dv/unit/mem/tb_slot_rsv.sv
