rtl/checkers/tsd_inclusion_pkg.sv
rtl/checkers/tsd_l2_chk.sv
rtl/checkers/tsd_axi_ready_chk.sv
rtl/checkers/tsd_l2_bank_chk.sv
rtl/checkers/tsd_l2_walk_chk.sv
rtl/checkers/tsd_inclusion_l1_chk.sv
rtl/checkers/tsd_inclusion_l2_chk.sv
rtl/checkers/tsd_l2_bind.sv
