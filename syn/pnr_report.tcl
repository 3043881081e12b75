source $::env(SCRIPTS_DIR)/load.tcl

set unit $::env(DESIGN_NAME)
set spef_file $::env(RESULTS_DIR)/6_final.spef
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set route_log $::env(LOG_DIR)/5_2_route.log
set report_file $::env(WORK_HOME)/pnr_report.rpt
set path_file $::env(REPORTS_DIR)/pnr_paths.rpt
file delete -force $path_file

proc fail { message } {
  puts stderr "pnr_report: $message"
  exit 1
}

foreach file [list $::env(RESULTS_DIR)/6_final.odb $spef_file $drc_file $route_log] {
  if { ![file exists $file] } {
    fail "missing $file"
  }
}

load_design 6_final.odb 6_final.sdc
read_spef $spef_file
set_propagated_clock [all_clocks]
source $::env(QS_ROOT)/syn/launch_reference.tcl
qs_launch_reference
source $::env(QS_ROOT)/syn/io_budget.tcl

# router violations from the final drc report, every line accounted for
set drc_count 0
set handle [open $drc_file r]
while { [gets $handle line] >= 0 } {
  if { [regexp {^violation type:} $line] } {
    incr drc_count
  } elseif { ![regexp {^\s*$|^\s+(srcs|bbox|comment|congestion|layer|type):?} $line] } {
    close $handle
    fail "unparsed line in $drc_file: $line"
  }
}
close $handle

# the router log must agree on the last iteration
set log_count ""
set handle [open $route_log r]
while { [gets $handle line] >= 0 } {
  regexp {Number of violations = ([0-9]+)} $line -> log_count
}
close $handle
if { $log_count eq "" } {
  fail "no violation count in $route_log"
}
if { $log_count != $drc_count } {
  fail "router log reports $log_count violations, drc report $drc_count"
}

set routed [expr { [design_is_routed] ? 1 : 0 }]

# cells and area without fill, tap and decap cells
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical_only [$master getName]] >= 0 } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}

# Setup and hold at both corners. The worst slacks include the recovery and removal checks
# on the asynchronous reset pins, which are also given apart, and a unit without any of
# them fails, because every unit clears its control state with rst_n.
sta::set_recovery_removal_checks_enabled 1
proc group_slack { min_max scene group } {
  set ends [find_timing_paths -path_delay $min_max -scenes $scene -path_group $group \
    -group_path_count 1]
  if { [llength $ends] == 0 } {
    return ""
  }
  return [get_property [lindex $ends 0] slack]
}

set corners {WC BC}
foreach scene $corners {
  if { [catch {
    set wns($scene) [sta::worst_slack -max -scene $scene]
    set tns($scene) [sta::total_negative_slack -max -scene $scene]
    set hold($scene) [sta::worst_slack -min -scene $scene]
    set recovery($scene) [group_slack max $scene asynchronous]
    set removal($scene) [group_slack min $scene asynchronous]
  } message] } {
    fail "corner $scene missing: $message"
  }
  foreach {name value} [list wns $wns($scene) tns $tns($scene) hold $hold($scene) \
    recovery $recovery($scene) removal $removal($scene)] {
    if { $value eq "" || ![string is double -strict $value] || abs($value) > 1e6 } {
      fail "no constrained $name path in $unit at $scene"
    }
  }
}

# reset pins with a recovery check, counted at the slow corner
set reset_ends [llength [find_timing_paths -path_delay max -scenes WC -path_group asynchronous \
  -group_path_count 1000000 -endpoint_path_count 1]]
if { $reset_ends == 0 } {
  fail "no recovery check in $unit"
}

# insertion delay of the built tree at each corner, rising edge; the skew inside the tree at
# either corner must stay within the skew budget that the port delays assume between units
set latency_text ""
foreach scene {BC WC} {
  sta::redirect_string_begin
  report_clock_latency -clocks clk -scenes $scene
  set text [sta::redirect_string_end]
  append latency_text "corner $scene\n$text\n"
  set found 0
  set rising 0
  foreach line [split $text "\n"] {
    if { [regexp {^rise -> rise} $line] } {
      set rising 1
    } elseif { $rising && [regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $line -> low high] } {
      set latency($scene) [list $low $high]
      set found 1
      break
    }
  }
  if { !$found } {
    fail "no rising clock latency at $scene"
  }
}

foreach scene $corners {
  report_checks -path_delay max -scenes $scene -group_path_count 10 -format end >> $path_file
  report_checks -path_delay max -scenes $scene -group_path_count 3 -fields {fanout cap slew} >> $path_file
  report_checks -path_delay min -scenes $scene -group_path_count 10 -format end >> $path_file
  report_checks -path_delay min -scenes $scene -group_path_count 3 >> $path_file
}
set handle [open $path_file a]
puts $handle $latency_text
close $handle

set skew_ok 1
foreach scene {BC WC} {
  set skew($scene) [expr { [lindex $latency($scene) 1] - [lindex $latency($scene) 0] }]
  if { $skew($scene) > $qs_skew_budget } {
    set skew_ok 0
    puts stderr [format "pnr_report: %s skew %.1f ps exceeds the skew budget of %.1f ps" \
      $scene $skew($scene) $qs_skew_budget]
  }
}

set pass [expr { $routed && $drc_count == 0 && $skew_ok }]
foreach scene $corners {
  foreach value [list $wns($scene) $hold($scene) $recovery($scene) $removal($scene)] {
    if { $value < 0 } {
      set pass 0
    }
  }
}
set out [open $report_file w]
puts $out [format "PNR %s cells %d area_um2 %.1f tns_wc_ps %.1f tns_bc_ps %.1f wns_wc_ps %.1f wns_bc_ps %.1f hold_wc_ps %.1f hold_bc_ps %.1f drc %d routed %d %s" \
  $unit $cells $area $tns(WC) $tns(BC) $wns(WC) $wns(BC) $hold(WC) $hold(BC) $drc_count $routed \
  [expr { $pass ? "pass" : "fail" }]]
puts $out [format "RESET %s pins %d recovery_wc_ps %.1f recovery_bc_ps %.1f removal_wc_ps %.1f removal_bc_ps %.1f" \
  $unit $reset_ends $recovery(WC) $recovery(BC) $removal(WC) $removal(BC)]
puts $out [format "CLOCK %s bc_min_ps %.1f bc_max_ps %.1f wc_min_ps %.1f wc_max_ps %.1f bc_skew_ps %.1f wc_skew_ps %.1f budget_ps %.1f" \
  $unit {*}$latency(BC) {*}$latency(WC) $skew(BC) $skew(WC) $qs_skew_budget]
close $out
