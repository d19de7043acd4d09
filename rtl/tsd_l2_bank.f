rtl/tsd_pkg.sv
rtl/common/tsd_secded_pkg.sv
rtl/common/tsd_ram_sp.sv
rtl/common/tsd_ram_1r1w_mask.sv
rtl/common/tsd_rr_arb.sv
rtl/common/tsd_secded_enc.sv
rtl/common/tsd_secded_dec.sv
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
