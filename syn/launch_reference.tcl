# unit-boundary delays against the unit's own clock tree
# Called once the clock is propagated. The earliest sink is the register or macro clock pin
# with the smallest arrival over the corners, which is the BC corner where hold is checked,
# and STA takes that pin's arrival at each corner as the reference of every port delay.
proc qs_launch_reference {} {
  source $::env(QS_ROOT)/syn/io_budget.tcl
  set clock [get_clocks clk]
  if { ![get_property $clock is_propagated] } {
    return
  }

  set earliest ""
  set earliest_ps 1e9
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin arrival_min_rise]
    if { $arrival ne "" && $arrival < $earliest_ps } {
      set earliest $pin
      set earliest_ps $arrival
    }
  }
  if { $earliest eq "" } {
    error "launch_reference: no clock sink with an arrival"
  }
  puts [format "launch reference %s at %.1f ps, skew budget %.1f ps" \
    [get_full_name $earliest] $earliest_ps $qs_skew_budget]

  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]
  set reset_port [get_ports -quiet rst_n]
  set data_inputs {}
  foreach port $inputs {
    if { [get_full_name $port] ne "rst_n" } {
      lappend data_inputs $port
    }
  }
  unset_input_delay $inputs
  unset_output_delay $outputs
  set io_hold [expr {$qs_io_min - $qs_skew_budget}]
  set_input_delay -max $qs_io_max -clock $clock -reference_pin $earliest $data_inputs
  set_input_delay -min $io_hold -clock $clock -reference_pin $earliest $data_inputs
  set_output_delay -max $qs_io_max -clock $clock -reference_pin $earliest $outputs
  set_output_delay -min $io_hold -clock $clock -reference_pin $earliest $outputs

  # the synchronizer is clocked from the top-level tree like any neighbouring register
  if { [llength $reset_port] > 0 } {
    set_input_delay -max $qs_reset_max -clock $clock -reference_pin $earliest $reset_port
    set_input_delay -min $qs_reset_min -clock $clock -reference_pin $earliest $reset_port
  }
}
