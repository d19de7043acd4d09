# Timing of a written netlist at the slow corner
#
# Words: top, netlist, output folder, then the top parameters the netlist was built with
# (other words, such as kept modules, are skipped), and as=BLOCK to time one module of the
# netlist alone under the stages of BLOCK.
# Synthesis times its own internal form, and some paths show only once the written netlist
# is read back, so every run of make synth times its netlist again here. The wires of a
# timing are estimated from the area of the netlist that is read, so a block of the
# full-size design is timed alone, in its own area, as well as within the whole.

set options [lassign $argv top netlist outdir]
set parameters [lsearch -all -inline -glob $options *=*]
set stage_block [lindex [lsearch -all -inline -glob $options as=*] 0]
file mkdir $outdir
set tooldir [file dirname [info script]]
source $tooldir/libraries.tcl
source $tooldir/stages.tcl

read_asap7_libraries
read_verilog -top $top $netlist
link_design -as_written $top
read_sdc syn/constraints.sdc

# Time a block of the full-size design from register to register only. Its ports are timed
# within the whole, against the real drivers and loads of the top, and the block budgets of the
# constraints would stand in for those here.
if {$stage_block ne ""} {
  set_false_path -from [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
  set_false_path -to [all_outputs]
}
set thread_count 4
if {[info exists ::env(TSD_SYNTH_THREADS)]} {
  set thread_count $::env(TSD_SYNTH_THREADS)
}
set_thread_count $thread_count

# Report the whole netlist, then each named stage
report_worst_slack -max > $outdir/results.txt
report_tns -max >> $outdir/results.txt
report_checks -path_count 10 -format end > $outdir/worst_endpoints.txt
report_checks -path_count 3 > $outdir/worst_paths.txt
if {$stage_block ne ""} {
  set stage_top [string range $stage_block 3 end]
} else {
  set stage_top $top
}
lassign [stages_of $stage_top $parameters] stages ends
report_stages $stages $ends $outdir
