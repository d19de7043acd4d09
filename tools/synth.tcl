# Block synthesis at the slow corner
#
# Words: top, file list, output folder, then any top parameters as name=value and modules to
# keep with the ports of their text. Reads the ASAP7 RVT slow-corner cells and the
# register-file and SRAM macros, the project's constraints, and writes the netlist, the cell
# counts and the ten worst setup paths. TSD_SYNTH_THREADS sets the threads (4 by default).

set options [lassign $argv top filelist outdir]
set parameters [lsearch -all -inline -glob $options *=*]
set kept_modules [lsearch -all -inline -not -glob $options *=*]
file mkdir $outdir
set tooldir [file dirname [info script]]
source $tooldir/libraries.tcl
source $tooldir/stages.tcl

read_asap7_libraries

# Read the design; file lists may nest one level with -f
proc list_files {path} {
  set result {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[string match "-f *" $line]} {
      set result [concat $result [list_files [string trim [string range $line 3 end]]]]
    } else {
      lappend result $line
    }
  }
  close $handle
  return $result
}
set files [list_files $filelist]
set parameter_options {}
foreach parameter $parameters {
  lappend parameter_options -parameter $parameter
}
if {[llength $kept_modules] > 0} {
  set_keep_hierarchy -ports {*}$kept_modules
}
read_rtl -top $top -ignore_assertions {*}$parameter_options {*}$files
read_sdc syn/constraints.sdc
set thread_count 4
if {[info exists ::env(TSD_SYNTH_THREADS)]} {
  set thread_count $::env(TSD_SYNTH_THREADS)
}
set_thread_count $thread_count

# Build the buffers at the ports of kept blocks into the netlist (TSD_BLOCK_PORT_BUFFERS).
# Each block is built once in its own area, and no layout step adds port buffers between the
# blocks of the top, so a net that crosses into eight L1s is then timed with the trees that
# drive it.
if {[info exists ::env(TSD_BLOCK_PORT_BUFFERS)]} {
  set_layout_estimate -no_port_buffers
}

# Limit the fan-out of the full-size design, so the snoop broadcast and every other net between
# blocks is built and timed with its buffer tree (142 block pins on one cell without it)
if {[info exists ::env(TSD_BLOCK_PORT_BUFFERS)]} {
  set_max_fanout 16 [current_design]
}

# Build and report
synthesize -effort medium
report_results > $outdir/results.txt
report_checks -path_count 10 -format end > $outdir/worst_endpoints.txt
report_checks -path_count 3 > $outdir/worst_paths.txt
report_cell_usage > $outdir/cells.txt

# Report the stages that the specification's timing section names
lassign [stages_of $top $parameters] stages ends
report_stages $stages $ends $outdir
write_netlist $outdir/netlist.v
report_results
