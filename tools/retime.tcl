# Timing of a written netlist at the slow corner
#
# Words: top, netlist, output folder, then the top parameters the netlist was built with
# (other words, such as kept modules, are skipped).
# Synthesis times its own internal form, and some paths show only once the written netlist
# is read back, so every run of make synth times its netlist again here.

set options [lassign $argv top netlist outdir]
set parameters [lsearch -all -inline -glob $options *=*]
file mkdir $outdir
set tooldir [file dirname [info script]]
source $tooldir/libraries.tcl
source $tooldir/stages.tcl

read_asap7_libraries
read_verilog -top $top $netlist
link_design -as_written $top
read_sdc syn/constraints.sdc
set_thread_count 4

# Report the whole netlist, then each named stage
report_worst_slack -max > $outdir/results.txt
report_tns -max >> $outdir/results.txt
report_checks -path_count 10 -format end > $outdir/worst_endpoints.txt
report_checks -path_count 3 > $outdir/worst_paths.txt
lassign [stages_of $top $parameters] stages ends
report_stages $stages $ends $outdir
