current_design $::env(DESIGN_NAME)

set clk_period 2778
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# unit outputs are registered, so a port gets a quarter of the cycle on its far side
set io_max [expr {$clk_period * 0.25}]
# a launching register in a neighbouring unit sits on the same clock tree, so the
# earliest arrival at an input also carries that tree's insertion delay; 50 ps is
# below the earliest fast-corner insertion delay measured on a laid-out unit's tree
# (53.6 ps, qs_init_power)
set clk_insertion 50
set io_min 20
set in_min [expr {$io_min + $clk_insertion}]
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $non_clock_inputs
set_input_delay -min $in_min -clock clk $non_clock_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n is released through the top-level synchronizer, and its tree is unbuffered
# before placement, so it is not timed here
set_false_path -from [get_ports rst_n]
