foreach lib $::env(QS_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(QS_NETLISTS) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(QS_SDC)

set unit $::env(DESIGN_NAME)
source $::env(QS_ROOT)/syn/io_budget.tcl
sta::set_recovery_removal_checks_enabled 1

# The synchronized reset leaves the last synchronizer flop and reaches every unit pin
# through a top-level tree that does not exist before placement, and the unbuffered net
# would put all its loads on one cell. The flop and its output gate are therefore given the
# launch of the budget, and the net the tree budget with no slew, which is how a unit's rst_n
# port is timed on its own. The trees inside the units are likewise ideal before placement.
proc leaf_pins { net direction } {
  set pins {}
  set iterator [$net connected_pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    if { [$pin is_leaf] && [get_property $pin direction] eq $direction } {
      lappend pins $pin
    }
  }
  $iterator finish
  return $pins
}

set reset_flops {}
foreach cell [all_registers] {
  if { [string match {u_reset_sync.*} [get_full_name $cell]] } {
    lappend reset_flops $cell
  }
}
if { [llength $reset_flops] == 0 } {
  puts stderr "ddrc_timing: no reset synchronizer in $unit"
  exit 1
}
set unit_reset [get_pins -quiet u_regs/rst_n]
if { [llength $unit_reset] == 0 } {
  puts stderr "ddrc_timing: no reset pin on u_regs"
  exit 1
}
set reset_net [get_nets -of_objects $unit_reset]
set root [leaf_pins $reset_net output]
if { [llength $root] != 1 } {
  puts stderr "ddrc_timing: the synchronized reset has [llength $root] drivers"
  exit 1
}
set root_cell [get_cells -of_objects $root]
if { [lsearch -exact $reset_flops $root_cell] >= 0 } {
  set launch_cell $root_cell
  set launch_pin $root
} else {
  # one inverter or buffer after the flop, as the synchronizer is mapped
  set gate_inputs [get_pins -of_objects $root_cell -filter "direction == input"]
  if { [llength $gate_inputs] != 1 } {
    puts stderr "ddrc_timing: [get_full_name $root_cell] is not a single-input gate"
    exit 1
  }
  set launch_pin [leaf_pins [get_nets -of_objects $gate_inputs] output]
  set launch_cell [get_cells -of_objects $launch_pin]
  if { [llength $launch_pin] != 1 || [lsearch -exact $reset_flops $launch_cell] < 0 } {
    puts stderr "ddrc_timing: the synchronized reset is not driven by a synchronizer flop"
    exit 1
  }
  set_assigned_delay -cell -from $gate_inputs -to $root 0
}
set clock_pin [get_pins -of_objects $launch_cell -filter "is_clock"]
set_assigned_delay -cell -max -from $clock_pin -to $launch_pin $qs_reset_launch_max
set_assigned_delay -cell -min -from $clock_pin -to $launch_pin $qs_reset_launch_min
set reset_loads [leaf_pins $reset_net input]

# set_assigned_delay -net searches all of the driver's edges once for every load, which is
# quadratic in the loads and did not finish on the reset net of the whole controller. The same
# arc delays are set here in one pass over the driver's edges.
proc assign_net_delay { driver loads min_max delay } {
  set wanted [dict create]
  foreach load $loads {
    foreach vertex [$load vertices] {
      dict set wanted $vertex 1
    }
  }
  set scene [sta::cmd_scene]
  set value [sta::time_ui_sta $delay]
  set found [dict create]
  foreach vertex [$driver vertices] {
    set edges [$vertex out_edge_iterator]
    while { [$edges has_next] } {
      set edge [$edges next]
      set to [$edge to]
      if { [dict exists $wanted $to] && ![sta::timing_role_is_check [$edge role]] } {
        foreach arc [$edge timing_arcs] {
          sta::set_arc_delay $edge $arc $scene $min_max $value
        }
        dict set found $to 1
      }
    }
    $edges finish
  }
  if { [dict size $found] != [dict size $wanted] } {
    puts stderr "ddrc_timing: [expr {[dict size $wanted] - [dict size $found]}] reset loads have no arc from the driver"
    exit 1
  }
}
assign_net_delay $root $reset_loads max $qs_reset_tree
assign_net_delay $root $reset_loads min 0
set_assigned_transition 0 $root
puts [format "ddrc_timing: reset from %s through %s to %d pins" [get_full_name $launch_cell] \
  [get_full_name $root] [llength $reset_loads]]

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

# recovery and removal of the synchronized reset at every flop of the design
proc reset_slack { min_max launch_cell } {
  set ends [find_timing_paths -path_delay $min_max -path_group asynchronous -from $launch_cell]
  if { [llength $ends] == 0 } {
    puts stderr "ddrc_timing: no $min_max check of the reset from the synchronizer"
    exit 1
  }
  return [get_property [lindex $ends 0] slack]
}
set recovery_slack [reset_slack max $launch_cell]
set removal_slack [reset_slack min $launch_cell]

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
foreach path_end [lrange [find_timing_paths -path_delay max -group_path_count 3 -unique_paths_to_endpoint -sort_by_slack] 0 2] {
  puts $out "worst [path_summary $path_end]"
}

# the same without the paths that the synchronizer launches
set_false_path -from $reset_flops
set wns_data [sta::worst_slack -max]
set tns_data [sta::total_negative_slack -max]
foreach path_end [lrange [find_timing_paths -path_delay max -group_path_count 3 -unique_paths_to_endpoint -sort_by_slack] 0 2] {
  puts $out "worst_data [path_summary $path_end]"
}
puts $out [format "DATA %s wns_ps %.1f tns_ps %.1f" $unit $wns_data $tns_data]
puts $out [format "RESET %s pins %d recovery_ps %.1f removal_ps %.1f" $unit [llength $reset_loads] \
  $recovery_slack $removal_slack]
puts $out [format "SYNTH %s cells %d wns_ps %.1f tns_ps %.1f" $unit $cells $wns $tns]
close $out
