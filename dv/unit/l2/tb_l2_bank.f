+incdir+dv/unit/l2
-f rtl/macros.f
-f rtl/tsd_l1.f
rtl/common/tsd_ram_1r1w_mask.sv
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
-f rtl/checkers.f
-f rtl/checkers_l2.f
-f dv/coverage/cover_l2.f
dv/tb/tsd_stim_pkg.sv
dv/tb/tsd_dv_pkg.sv
dv/unit/l2/tb_l2_bank.sv
