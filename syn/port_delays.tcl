# Port budgets after clock tree synthesis

# Count every input and output from the clock pin of the earliest register of the tree. The
# registers that drive the inputs and capture the outputs hang on the same tree, so each corner
# then takes its own latency at both ends of a port path, for setup and for hold. The repair at
# clock tree synthesis is skipped in config.mk, because it would pad the inputs for hold before
# this hook runs.
set clock_name   clk_i
set clock_object [get_clocks $clock_name]
set period       [get_property $clock_object period]
set input_max    [expr {0.30 * $period}]
set input_min    [expr {0.02 * $period}]
set output_max   [expr {0.30 * $period}]
set output_min   [expr {-0.02 * $period}]

# Find the register clock pin that the tree reaches first
set reference_pin ""
set earliest ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_min_rise]
  if {![string is double -strict $arrival]} {
    continue
  }
  if {$earliest eq "" || $arrival < $earliest} {
    set earliest $arrival
    set reference_pin $pin
  }
}
if {$reference_pin eq ""} {
  error "port_delays: no register clock pin with a clock arrival on $clock_name"
}

# Move every port but the clock onto that pin
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_name]]
set outputs [all_outputs]
set_input_delay -max $input_max -clock $clock_object -reference_pin $reference_pin $inputs
set_input_delay -min $input_min -clock $clock_object -reference_pin $reference_pin $inputs
set_output_delay -max $output_max -clock $clock_object -reference_pin $reference_pin $outputs
set_output_delay -min $output_min -clock $clock_object -reference_pin $reference_pin $outputs
puts [format "port_delays: ports counted from %s, which the clock reaches at %.2f ps" \
  [get_full_name $reference_pin] $earliest]
