source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set unit $::env(DESIGN_NAME)
set scene WC
set report_file $::env(WORK_HOME)/synth_timing.rpt
set path_file $::env(REPORTS_DIR)/synth_paths.rpt

set cells [llength [[ord::get_db_block] getInsts]]
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] isBlock] } {
    incr macros
  }
}

# Timing before placement, no parasitics. The rst_n port has no driving cell, so the reset
# reaches every pin at its input delay with no slew, and recovery and removal measure the
# budget alone. The unit's own reset tree is built, and timed, from placement on.
sta::set_recovery_removal_checks_enabled 1
set wns [sta::worst_slack -max -scene $scene]
set tns [sta::total_negative_slack -max -scene $scene]
set wns_hold [sta::worst_slack -min -scene BC]
set reset_line ""
if { [llength [get_ports -quiet rst_n]] > 0 } {
  # a search frees the paths of the one before
  set slacks {}
  foreach {min_max check_scene} [list max $scene min BC] {
    set ends [find_timing_paths -path_delay $min_max -scenes $check_scene -path_group asynchronous]
    if { [llength $ends] == 0 } {
      puts stderr "synth_timing: no recovery or removal check in $unit"
      exit 1
    }
    lappend slacks [get_property [lindex $ends 0] slack]
  }
  set reset_line [format "reset recovery_wc_ps %.1f removal_bc_ps %.1f" {*}$slacks]
}

foreach {name value} [list cells $cells wns $wns tns $tns] {
  if { $value eq "" || ![string is double -strict $value] } {
    puts stderr "synth_timing: $name missing for $unit"
    exit 1
  }
}

# a slack of 1e30 means nothing was constrained
if { abs($wns) > 1e6 } {
  puts stderr "synth_timing: no constrained path in $unit"
  exit 1
}

report_checks -path_delay max -scenes $scene -group_path_count 20 -format end > $path_file
report_checks -path_delay max -scenes $scene -group_path_count 5 -fields {fanout} >> $path_file

# the issue loop is found through the nets between the two units of the wrapper
if { [info exists ::env(QS_LOOP_NETS)] && $::env(QS_LOOP_NETS) ne "" } {
  set loop_nets [get_nets $::env(QS_LOOP_NETS)]
  if { [llength $loop_nets] == 0 } {
    puts stderr "synth_timing: no net matches $::env(QS_LOOP_NETS)"
    exit 1
  }
  set loop_file $::env(REPORTS_DIR)/synth_loop.rpt
  report_checks -path_delay max -scenes $scene -through $loop_nets -group_path_count 5 > $loop_file
}

proc path_summary { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  return [format "from %s to %s arrival_ps %.1f slack_ps %.1f" $start $end $arrival [get_property $path_end slack]]
}

set out [open $report_file w]
puts $out [format "macros %d wns_hold_bc_ps %.1f" $macros $wns_hold]
if { $reset_line ne "" } {
  puts $out $reset_line
}
foreach path_end [lrange [find_timing_paths -path_delay max -scenes $scene -group_path_count 3 -unique_paths_to_endpoint -sort_by_slack] 0 2] {
  puts $out "worst [path_summary $path_end]"
}
if { [info exists loop_nets] } {
  set loop_ends [find_timing_paths -path_delay max -scenes $scene -through $loop_nets]
  if { [llength $loop_ends] == 0 } {
    puts stderr "synth_timing: no path through the issue loop"
    exit 1
  }
  puts $out "LOOP $unit [path_summary [lindex $loop_ends 0]]"
}
puts $out [format "SYNTH %s cells %d wns_ps %.1f tns_ps %.1f" $unit $cells $wns $tns]
close $out
