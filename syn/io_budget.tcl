# clock and unit-boundary budget, shared by constraint.sdc and the layout hooks
set qs_clk_period 2778

# unit outputs are registered, so a port gets a quarter of the cycle on its far side
set qs_io_max [expr {$qs_clk_period * 0.25}]
set qs_io_min 20

# The top-level tree is balanced across the units, so a neighbouring unit's register is
# clocked at about the capturing unit's own earliest sink insertion. This budget covers the
# skew between two units' trees. It must be at least 30 ps and at least the largest skew
# measured inside a unit's tree at BC (72.6 ps on qs_host_port, between its macro and
# register sinks), and pnr_report.tcl fails a unit whose own BC skew exceeds it.
set qs_skew_budget 80
