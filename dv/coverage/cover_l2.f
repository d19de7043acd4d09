dv/coverage/tsd_l2_presence_cover.sv
dv/coverage/tsd_cover_l2_binds.sv
