# Block synthesis at the slow corner
#
# Words: top, file list, output folder. Reads the ASAP7 RVT slow-corner cells and the
# register-file and SRAM macros, the project's constraints, and writes the netlist, the
# cell counts and the ten worst setup paths.

lassign $argv top filelist outdir
file mkdir $outdir

set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
set cells {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cells [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
lappend cells [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macros [list $libdir/fakeram7_128x64.lib $libdir/fakeregfile_128x64.lib]

# Read cells, macros and layers
foreach lib [concat $cells $macros] {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib
}
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_lef -library [list $platform/lef/fakeram7_128x64.lef $platform/lef/fakeregfile_128x64.lef]

# Read the design; macros stay instances of the library
set files {}
foreach line [split [exec grep -v -E {^\s*(#|$)} $filelist] "\n"] {
  if {[string match "-f *" $line]} {
    foreach inner [split [exec grep -v -E {^\s*(#|$)} [lindex $line 1]] "\n"] {
      lappend files $inner
    }
  } else {
    lappend files $line
  }
}
read_rtl -top $top -ignore_assertions {*}$files
read_sdc syn/constraints.sdc
set_thread_count 8

# Build and report
synthesize -effort medium
report_results > $outdir/results.txt
report_checks -path_count 10 -format end > $outdir/worst_endpoints.txt
report_checks -path_count 3 > $outdir/worst_paths.txt
report_cell_usage > $outdir/cells.txt
write_netlist $outdir/netlist.v
puts [exec cat $outdir/results.txt]
