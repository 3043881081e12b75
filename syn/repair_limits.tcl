# hold repair at unit inputs
# The minimum input delay assumes a launching clock tree far shorter than the tree of a
# unit with thousands of input registers, so repair there needs more hold buffers than the
# flow's default limit of 20% of the instances. The limit is raised, not the input delay.
if { [info procs qs_flow_repair_timing_helper] eq "" } {
  rename repair_timing_helper qs_flow_repair_timing_helper

  proc repair_timing_helper { args } {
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
