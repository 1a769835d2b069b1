# Routed unit checks at both corners, run through the flow's "make run" after "finish"

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  read_spef $spef
} else {
  puts "cll: no parasitics in $spef"
}
set_propagated_clock [all_clocks]

# Every port has a delay and every endpoint a check
source [file join [file dirname $::env(SDC_FILE)] unconstrained.tcl]
cll_report_unconstrained

# Router DRC, counted from the final detailed route report
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set violations 0
  set channel [open $drc_report r]
  while {[gets $channel line] >= 0} {
    if {[string match "*violation type*" $line]} {
      incr violations
    }
  }
  close $channel
  puts "cll: drc violations $violations"
} else {
  puts "cll: drc violations none"
}

# Signal nets with more than one pin and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "cll: unrouted nets $unrouted"

# Worst and total negative setup and hold slack per corner
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
    if {[llength $ends] > 0} {
      puts "cll: $check slack $corner [format %.1f [get_property [lindex $ends 0] slack]]"
    } else {
      puts "cll: $check slack $corner none"
    }
    puts "cll: $check tns $corner [format %.1f [total_negative_slack -corner $corner -$delay]]"
  }
}

report_checks -path_delay max -corner WC -group_path_count 3 -format end
report_checks -path_delay min -corner BC -group_path_count 3 -format end

# Clock insertion delay at each corner
foreach corner {WC BC} {
  report_clock_latency -scenes $corner -digits 1
}

# Worst hold path from a data input port at each corner. Its launch starts at
# the clock arrival on the SDC's reference flop.
set data_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk_i lane_clk_i rst_ni lane_rst_ni wclk_i rclk_i wrst_ni rrst_ni}} {
    lappend data_inputs $port
  }
}
if {[llength $data_inputs] > 0} {
  foreach corner {WC BC} {
    report_checks -from $data_inputs -path_delay min -corner $corner -format full_clock_expanded -digits 1
  }
}
