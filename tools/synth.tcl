# Block synthesis at the slow corner
#
# Words: top, file list, output folder, then any top parameters as name=value and modules to
# keep with the ports of their text. Reads the ASAP7 RVT slow-corner cells and the
# register-file and SRAM macros, the project's constraints, and writes the netlist, the cell
# counts and the ten worst setup paths.

set options [lassign $argv top filelist outdir]
set parameters [lsearch -all -inline -glob $options *=*]
set kept_modules [lsearch -all -inline -not -glob $options *=*]
file mkdir $outdir

set platform $::env(FLOW_HOME)/platforms/asap7
set libdir $platform/lib/NLDM
set cells {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cells [glob $libdir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
lappend cells [glob $libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macros {}
foreach shape {fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
  lappend macros $libdir/$shape.lib
}

# Read cells, macros and layers
foreach lib [concat $cells $macros] {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib
}
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef -library $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach shape {fakeram7_128x64 fakeram7_64x256 fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64} {
  read_lef -library $platform/lef/$shape.lef
}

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
set_thread_count 8

# Build and report
synthesize -effort medium
report_results > $outdir/results.txt
report_checks -path_count 10 -format end > $outdir/worst_endpoints.txt
report_checks -path_count 3 > $outdir/worst_paths.txt
report_cell_usage > $outdir/cells.txt

# Report the stages that the specification's timing section names
set stages [dict create \
  tsd_l1 [dict create \
    commit {bus_l1_commit_i*} \
    bus_inputs {bus_l1_*} \
    core_inputs {core_l1_req*} \
    S1 {u_tag_pipe.u_select.s1_q*} \
    S2 {u_tag_pipe.u_lookup.s2_q* u_tag_pipe.u_lookup.s2_look* u_data_array.out_row_s2_q* u_data_array.out_word_s2_q*} \
    S3 {u_tag_pipe.u_respond.s3_q*} \
    snoop_S1 {u_snoop_pipe.snoop_s1_q*} \
    A1 {u_atomics.a1_q* u_atomics.a1_memory_q* u_atomics.a1_operand_q* u_atomics.a1_amo_fn_q*} \
    snoop_write {u_tag_pipe.u_line_state.snoop_wr_q*}] \
  tsd_bus_fabric [dict create \
    A2 {u_arbiter.req_valid_a2_q* u_arbiter.req_body_a2_q* u_arbiter.pair_hit_a2_q* u_arbiter.window_hit_a2_q*}] \
  tsd_l2_bank [dict create \
    T1 {u_lookup.stage_one_q* u_lookup.walk_one_q* u_lookup.walk_way_one_q* u_lookup.tag_wr_last_q*} \
    T2 {u_lookup.stage_two_q*} \
    T3 {u_lookup.stage_three_q* u_lookup.victim_ptr_q*} \
    T4 {u_lookup.stage_four_q* code_four_q*} \
    tag_write {tag_wr_q* tag_wr_ways_q*} \
    sweep {u_tags.sweep_q*} \
    walk {u_walk.*}]]
if {[dict exists $stages $top]} {
  dict for {stage pattern} [dict get $stages $top] {
    report_checks -from $pattern -path_count 3 -format end > $outdir/stage_$stage.txt
  }
}
write_netlist $outdir/netlist.v
report_results
