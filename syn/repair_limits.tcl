source $::env(QS_ROOT)/syn/launch_reference.tcl

# recovery and removal on the reset pins are repaired with setup and hold
sta::set_recovery_removal_checks_enabled 1

# repair against the built tree
# Port delays are moved onto the unit's earliest clock sink before each repair after clock
# tree synthesis. Units with many input registers and macros may still need more hold
# buffers than the flow's default limit of 20% of the instances, so the limit is raised.
if { [info procs qs_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper qs_flow_repair_timing_helper

  proc repair_timing_helper { args } {
    qs_launch_reference
    qs_flow_repair_timing_helper -max_buffer_percent $::env(QS_MAX_BUFFER_PERCENT) {*}$args
  }
}

# legalization after repair
# Hold buffers crowd the input pins of registers and macros, and the legalizer's default
# search of 500 sites and 100 rows then fails to place a few of them.
if { [info procs qs_flow_detailed_placement] eq "" } {
  rename detailed_placement qs_flow_detailed_placement

  proc detailed_placement { args } {
    if { [lsearch -exact $args -max_displacement] < 0 } {
      lappend args -max_displacement $::env(QS_MAX_DISPLACEMENT)
    }
    qs_flow_detailed_placement {*}$args
  }
}
