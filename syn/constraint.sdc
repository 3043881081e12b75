current_design $::env(DESIGN_NAME)

source $::env(QS_ROOT)/syn/io_budget.tcl

set clk_port [get_ports clk]
create_clock -name clk -period $qs_clk_period $clk_port

set reset_port [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ne "rst_n" } {
    lappend data_inputs $port
  }
}

# Before clock tree synthesis the clock is ideal and every sink sits at zero insertion. After it
# the layout hook (launch_reference.tcl) re-issues these delays relative to the unit's earliest
# clock sink at each corner, so a neighbouring register launches at that insertion less the
# skew budget, and a neighbouring capture happens at most the skew budget after it.
set_input_delay -max $qs_io_max -clock clk $data_inputs
set_input_delay -min [expr {$qs_io_min - $qs_skew_budget}] -clock clk $data_inputs
set_output_delay -max $qs_io_max -clock clk [all_outputs]
set_output_delay -min [expr {$qs_io_min - $qs_skew_budget}] -clock clk [all_outputs]

# The rst_n of the controller is the asynchronous board reset into the synchronizer, so it is
# not timed. A unit's rst_n is the synchronized reset, released on a clock edge, and its
# recovery and removal are checked against the synchronizer's launch and the top-level tree.
if { $::env(DESIGN_NAME) eq "qs_ddrc" } {
  set_false_path -from $reset_port
} elseif { [llength $reset_port] > 0 } {
  set_input_delay -max $qs_reset_max -clock clk $reset_port
  set_input_delay -min $qs_reset_min -clock clk $reset_port
}
