# Tsodilo-L1D block constraints

# Times are in picoseconds, as in the ASAP7 libraries
set clock_port   clk_i
set reset_port   rst_ni
set clock_period 2500

# Budgets for the logic outside the block, as parts of the period
set input_max  [expr {0.30 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.02 * $clock_period}]

# Clock
create_clock -name clk_i -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]
set_clock_transition 20 [get_clocks clk_i]

# Separate data inputs from the clock and the reset
set clock_object [get_ports $clock_port]
set reset_object [get_ports $reset_port]
set data_inputs  [lsearch -inline -all -not -exact [all_inputs] $clock_object]
set data_inputs  [lsearch -inline -all -not -exact $data_inputs $reset_object]

# Input and output delays, minimum and maximum on every port. From clock tree synthesis on,
# the inputs count from the clock pin of the earliest register of the block (hook in
# input_latency.tcl), because the registers that drive them hang on the same tree and launch
# no earlier than that. Counted from the ideal edge, the hold check would ask the repair to
# pad every input to a macro pin by the whole tree latency.
set_input_delay -max $input_max -clock clk_i $data_inputs
set_input_delay -min $input_min -clock clk_i $data_inputs
set_input_delay -max $input_max -clock clk_i $reset_object
set_input_delay -min $input_min -clock clk_i $reset_object
set_output_delay -max $output_max -clock clk_i [all_outputs]
set_output_delay -min $output_min -clock clk_i [all_outputs]

# Leave the L1 perform records untimed. The top leaves l1_perf_o unconnected and only the
# testbench monitors read it, so no register of the chip captures these paths.
set perf_outputs [get_ports -quiet {l1_perf_o*}]
if {[llength $perf_outputs] > 0} {
  set_false_path -to $perf_outputs
}

# Give the L2 read beats 15% of the period on the memory side and 85% in the bank, because
# they leave registers of the memory side with no logic behind them. From clock tree synthesis
# on, both sides count from the clock pin of their earliest register (input_latency.tcl).
set beat_budget [expr {0.15 * $clock_period}]
set axi_beat_inputs [get_ports -quiet {mem_bank_rd_i*}]
if {[llength $axi_beat_inputs] > 0} {
  set_input_delay -max $beat_budget -clock clk_i $axi_beat_inputs
}
set axi_beat_outputs [get_ports -quiet {mem_bank_rd_o*}]
if {[llength $axi_beat_outputs] > 0} {
  set_output_delay -max [expr {$clock_period - $beat_budget}] -clock clk_i $axi_beat_outputs
}

# Port loads and drives
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_object

# The reset reaches every flop as one unbuffered net until placement, so its timing means
# nothing before then. It is cut here and timed again from clock tree synthesis on by the hook
# in reset_timing.tcl, because its release comes from a synchronizer flop of this clock.
set_false_path -from $reset_object

# At the top level the reset reaches the flops from its synchronizer, again as one unbuffered
# net before placement. Only its recovery and removal are cut, and the net is taken as ideal,
# so the synchronous paths through the port readies and valids that the reset gates stay
# timed. Blocks without the synchronizer find nothing here.
set reset_sync_cells [get_cells -quiet {u_reset_sync.sync_q*}]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_sync_cells -to [all_registers -async_pins]
  set_ideal_network -no_propagate [get_nets rst_sync_n]
}
