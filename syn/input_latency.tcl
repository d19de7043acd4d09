# Input budgets after clock tree synthesis

# Count every input from the clock pin of the earliest register of the tree. The registers
# that drive these ports hang on the same tree, so each corner then takes its own latency
# for both the hold and the setup check. The repair at clock tree synthesis is skipped in
# config.mk, because it would pad the inputs for hold before this hook runs.
set clock_name   clk_i
set clock_object [get_clocks $clock_name]
set period       [get_property $clock_object period]
set input_max    [expr {0.30 * $period}]
set input_min    [expr {0.02 * $period}]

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
  error "input_latency: no register clock pin with a clock arrival on $clock_name"
}

# Move every input but the clock onto that pin
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_name]]
set_input_delay -max $input_max -clock $clock_object -reference_pin $reference_pin $inputs
set_input_delay -min $input_min -clock $clock_object -reference_pin $reference_pin $inputs

# Keep the shorter budget of the L2 bank's read beats (constraints.sdc)
set axi_beat_inputs [get_ports -quiet {mem_bank_rd_i*}]
if {[llength $axi_beat_inputs] > 0} {
  set_input_delay -max [expr {0.15 * $period}] -clock $clock_object -reference_pin $reference_pin \
    $axi_beat_inputs
}

# Count the memory side's read beats from that pin too, so that their budget meets the bank's
set axi_beat_outputs [get_ports -quiet {mem_bank_rd_o*}]
if {[llength $axi_beat_outputs] > 0} {
  set_output_delay -max [expr {0.85 * $period}] -clock $clock_object -reference_pin $reference_pin \
    $axi_beat_outputs
  set_output_delay -min [expr {-0.02 * $period}] -clock $clock_object -reference_pin $reference_pin \
    $axi_beat_outputs
  puts "input_latency: [llength $axi_beat_outputs] read-beat outputs counted from the same pin"
}

puts [format "input_latency: inputs counted from %s, which the clock reaches at %.2f ps" \
  [get_full_name $reference_pin] $earliest]
