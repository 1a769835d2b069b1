# Clock and hold at the RAM macros of a partial layout, run through the flow's "make run"

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(CLL_STAGE).odb $::env(CLL_STAGE).sdc
if {[string match 5_* $::env(CLL_STAGE)]} {
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}
set_propagated_clock [all_clocks]

# Flop clock arrival at BC (the least over the corners) and the SDC's reference flop
set names {}
set arrivals {}
foreach pin [all_registers -edge_triggered -clock core_clk -clock_pins] {
  if {[string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  lappend names [get_full_name $pin]
  lappend arrivals [get_property $pin arrival_min_rise]
}
set arrivals [lsort -real $arrivals]
set count [llength $arrivals]
puts [format "cll: flops %d clock arrival min %.1f median %.1f max %.1f" $count \
  [lindex $arrivals 0] [lindex $arrivals [expr {$count / 2}]] [lindex $arrivals end]]
set reference [get_pins [lindex [lsort -dictionary $names] 0]]
puts [format "cll: reference %s clock arrival %.1f" [get_full_name $reference] \
  [get_property $reference arrival_min_rise]]

# Each macro clock pin with its driver, and the worst hold at the macro's write data
foreach inst [[ord::get_db_block] getInsts] {
  if {![string match fake* [[$inst getMaster] getName]]} {
    continue
  }
  set macro [$inst getName]
  foreach name {wclk rclk} {
    set pin [get_pins $macro/$name]
    set net [get_nets -of_objects $pin]
    set driver [get_pins -of_objects $net -filter "direction==output"]
    set fanout [llength [get_pins -of_objects $net -filter "direction==input"]]
    puts [format "cll: clock pin %s/%s driver %s fanout %d arrival %.1f worst slew %.1f" \
      $macro $name [get_full_name $driver] $fanout \
      [get_property $pin arrival_min_rise] [get_property $pin slew_max]]
  }
  set worst {}
  set failing 0
  foreach pin [get_pins $macro/wdata_in*] {
    set slack [get_property $pin slack_min]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      incr failing
    }
  }
  puts [format "cll: write data %s worst hold %.1f failing %d" $macro $worst $failing]
}

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
    if {[llength $ends] > 0} {
      puts "cll: $check slack $corner [format %.1f [get_property [lindex $ends 0] slack]]"
    }
    puts "cll: $check tns $corner [format %.1f [total_negative_slack -corner $corner -$delay]]"
  }
}
