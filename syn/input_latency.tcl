# Input hold budget after clock tree synthesis

# Add the earliest clock latency at BC to the minimum delay of every data and reset input.
# The registers that drive these ports sit in the same clock tree as this block's own, so
# their launch is no earlier than the first sink of this tree. The BC figure is used at both
# corners because the tree is slower at WC.
set clock_name   clk_i
set min_share    0.02
set clock_object [get_clocks $clock_name]
set period       [get_property $clock_object period]

# Read the earliest latency over both edges
sta::redirect_string_begin
report_clock_latency -clock $clock_object -corner BC
set latency_text [sta::redirect_string_end]
set earliest ""
foreach {match early} [regexp -all -inline {\n\s*(-?[0-9.]+)\s+-?[0-9.]+\s+latency} $latency_text] {
  if {$earliest eq "" || $early < $earliest} {
    set earliest $early
  }
}
if {$earliest eq ""} {
  error "input_latency: no clock latency reported for $clock_name"
}

# Set the minimum delay of every input but the clock
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set input_min [expr {$min_share * $period + $earliest}]
set_input_delay -min $input_min -clock $clock_object $inputs
puts [format "input_latency: earliest sink at %.2f ps, input minimum delay now %.2f ps" \
  $earliest $input_min]
