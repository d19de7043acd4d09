rtl/tsd_pkg.sv
rtl/l1/tsd_l1_pkg.sv
rtl/common/tsd_secded_pkg.sv
rtl/common/tsd_ram_sp.sv
rtl/common/tsd_ram_1r1w.sv
rtl/common/tsd_fifo.sv
rtl/common/tsd_rr_arb.sv
rtl/common/tsd_secded_enc.sv
rtl/common/tsd_secded_dec.sv
rtl/common/tsd_reset_sync.sv
rtl/l1/tsd_data_array.sv
-f rtl/macros.f
rtl/checkers/tsd_fifo_chk.sv
rtl/checkers/tsd_rr_arb_chk.sv
rtl/checkers/tsd_data_array_chk.sv
rtl/checkers/tsd_lib_binds.sv
