# Sign-off figures of a routed block

set signoff_file $::env(REPORTS_DIR)/6_signoff.txt
set handle [open $signoff_file w]

# Count signal nets with more than one pin and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $handle "routed_nets $routed"
puts $handle "unrouted_nets $unrouted"

# Report worst setup and hold slack at each corner
proc worst_slack {corner delay args} {
  sta::redirect_string_begin
  report_checks -path_delay $delay -corner $corner -group_path_count 1 {*}$args
  set text [sta::redirect_string_end]
  set slacks [regexp -all -inline {(-?[0-9.]+)\s+slack} $text]
  if {$slacks eq ""} {
    error "signoff_report: no $delay path at corner $corner"
  }

  # Take the worst over the path groups, which are reported one path each
  set worst ""
  foreach {match slack} $slacks {
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
foreach corner [sta::corners] {
  set name [$corner name]
  puts $handle "setup_slack_$name [worst_slack $name max]"
  puts $handle "hold_slack_$name [worst_slack $name min]"
}

# Show that the reset release is timed, as recovery and removal from the reset port
set reset_port [get_ports rst_ni]
puts $handle "reset_recovery_slack_WC [worst_slack WC max -from $reset_port]"
puts $handle "reset_removal_slack_BC [worst_slack BC min -from $reset_port]"

close $handle
puts "signoff_report: wrote $signoff_file"
