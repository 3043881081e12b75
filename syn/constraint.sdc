current_design $::env(DESIGN_NAME)

source $::env(QS_ROOT)/syn/io_budget.tcl

set clk_port [get_ports clk]
create_clock -name clk -period $qs_clk_period $clk_port

# Before clock tree synthesis the clock is ideal and every sink sits at zero insertion. After it
# the layout hook (launch_reference.tcl) re-issues these delays relative to the unit's earliest
# clock sink at each corner, so a neighbouring register launches at that insertion less the
# skew budget, and a neighbouring capture happens at most the skew budget after it.
set non_clock_inputs [all_inputs -no_clocks]
set_input_delay -max $qs_io_max -clock clk $non_clock_inputs
set_input_delay -min [expr {$qs_io_min - $qs_skew_budget}] -clock clk $non_clock_inputs
set_output_delay -max $qs_io_max -clock clk [all_outputs]
set_output_delay -min [expr {$qs_io_min - $qs_skew_budget}] -clock clk [all_outputs]

# rst_n is released through the top-level synchronizer, and its tree is unbuffered
# before placement, so it is not timed here
set_false_path -from [get_ports rst_n]
