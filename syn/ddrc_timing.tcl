foreach lib $::env(QS_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(QS_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(QS_SDC)

set unit $::env(DESIGN_NAME)
set cells [sta::network_leaf_instance_count]
set wns [sta::worst_slack -max]
set tns [sta::total_negative_slack -max]

foreach {name value} [list cells $cells wns $wns tns $tns] {
  if { $value eq "" || ![string is double -strict $value] } {
    puts stderr "ddrc_timing: $name missing for $unit"
    exit 1
  }
}
if { abs($wns) > 1e6 } {
  puts stderr "ddrc_timing: no constrained path in $unit"
  exit 1
}

set path_file $::env(QS_REPORT_DIR)/synth_paths.rpt
report_checks -path_delay max -group_path_count 20 -format end > $path_file
report_checks -path_delay max -group_path_count 5 -fields {fanout} >> $path_file

proc path_summary { path_end } {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set arrival [get_property [lindex [get_property $path_end points] end] arrival]
  return [format "from %s to %s arrival_ps %.1f slack_ps %.1f" $start $end $arrival [get_property $path_end slack]]
}

set out [open $::env(QS_REPORT_DIR)/synth_timing.rpt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -unique_paths_to_endpoint] {
  puts $out "worst [path_summary $path_end]"
}

# the synchronized reset fans out unbuffered to every flop before placement, as rst_n does in a
# unit, so the paths it launches are also reported apart from the others
set reset_sync {}
foreach cell [get_cells *] {
  if { [string match {u_reset_sync.*} [get_full_name $cell]] } {
    lappend reset_sync $cell
  }
}
if { [llength $reset_sync] == 0 } {
  puts stderr "ddrc_timing: no reset synchronizer in $unit"
  exit 1
}
set_false_path -from $reset_sync
set wns_data [sta::worst_slack -max]
set tns_data [sta::total_negative_slack -max]
foreach path_end [find_timing_paths -path_delay max -group_path_count 3 -unique_paths_to_endpoint] {
  puts $out "worst_data [path_summary $path_end]"
}
puts $out [format "DATA %s wns_ps %.1f tns_ps %.1f" $unit $wns_data $tns_data]
puts $out [format "SYNTH %s cells %d wns_ps %.1f tns_ps %.1f" $unit $cells $wns $tns]
close $out
