# clock and unit-boundary budget, shared by constraint.sdc and the layout hooks
set qs_clk_period 2778

# unit outputs are registered, so a port gets a quarter of the cycle on its far side
set qs_io_max [expr {$qs_clk_period * 0.25}]
set qs_io_min 20

# The top-level tree is balanced across the units, so a neighbouring unit's register is
# clocked at about the capturing unit's own earliest sink insertion. This budget covers the
# skew between two units' trees. It must be at least 30 ps and at least the largest skew
# measured inside a unit's tree (72.6 ps on qs_host_port at BC, between its macro and
# register sinks), and pnr_report.tcl fails a unit whose own skew exceeds it at either corner.
set qs_skew_budget 80

# synchronized reset
# A unit's rst_n comes from the last flop of the top-level synchronizer and its output
# inverter (DFFASRHQNx1 and INVx3), which take 131.5 ps at WC into 10 fF and 44.3 ps at BC
# into 1 fF. The top-level tree from there to the unit pins is not laid out, so it gets
# 1000 ps, about twice an estimate of 500 ps for a repeated route across a die of 0.7 mm
# (the controller's cells at 40% utilization) with the flow's signal wire RC and the fanout
# to the units. Its shortest delay is taken as zero.
set qs_reset_launch_max 131.5
set qs_reset_launch_min 44.3
set qs_reset_tree 1000
set qs_reset_max [expr {$qs_reset_launch_max + $qs_reset_tree}]
set qs_reset_min [expr {$qs_reset_launch_min - $qs_skew_budget}]
