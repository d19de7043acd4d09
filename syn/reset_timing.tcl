# Time the reset release once the reset net is buffered

# Drop the pre-placement cut so recovery and removal are checked like any data path
unset_path_exceptions -from [get_ports rst_ni]
puts "reset_timing: rst_ni timed from here on"
