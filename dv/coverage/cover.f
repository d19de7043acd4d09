+incdir+dv/coverage
dv/coverage/tsd_tag_pipe_cover.sv
dv/coverage/tsd_snoop_pipe_cover.sv
dv/coverage/tsd_mshr_file_cover.sv
dv/coverage/tsd_wb_buffer_cover.sv
dv/coverage/tsd_core_port_cover.sv
dv/coverage/tsd_atomics_cover.sv
dv/coverage/tsd_l1_cover.sv
dv/coverage/tsd_bus_fabric_cover.sv
dv/coverage/tsd_axi_cover.sv
dv/coverage/tsd_cover_binds.sv
