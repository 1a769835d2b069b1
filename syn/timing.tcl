# Setup timing after synthesis at the slow corner, run through the flow's "make run"

source $::env(SCRIPTS_DIR)/load.tcl

# 1_2_yosys.sdc is a plain copy of constraint.sdc, so its pre-placement rule still applies
load_design 1_synth.odb 1_2_yosys.sdc

# Every port has a delay and every endpoint a check
source [file join [file dirname $::env(SDC_FILE)] unconstrained.tcl]
cll_report_unconstrained

puts "cll: cells [llength [get_cells *]]"
puts "cll: macros [llength [get_cells -quiet -filter "ref_name =~ fake*" *]]"

# Cell and macro area in um^2 from the LEF sizes
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    set macro_area [expr {$macro_area + $area}]
  } else {
    set cell_area [expr {$cell_area + $area}]
  }
}
puts "cll: area [format %.1f [expr {$cell_area + $macro_area}]] standard cells [format %.1f $cell_area] macros [format %.1f $macro_area]"

report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout cap slew} -digits 1
report_tns -digits 1
report_wns -digits 1

# Worst endpoint of each capturing clock and of each kept top-level instance,
# so a whole-design run shows the slack of every clock and unit
set clock_slack [dict create]
set unit_slack [dict create]
foreach path [find_timing_paths -path_delay max -corner WC -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set slack [get_property $path slack]
  set from [get_full_name [get_property $path startpoint]]
  set to [get_full_name [get_property $path endpoint]]
  set clock [get_name [get_property $path endpoint_clock]]
  set keys [list clock_slack $clock]
  set instance [join [lrange [split $to /] 0 end-1] /]
  if {[string first / $instance] > 0} {
    lappend keys unit_slack [lindex [split $instance /] 0]
  }
  foreach {table key} $keys {
    if {![dict exists [set $table] $key] || $slack < [lindex [dict get [set $table] $key] 0]} {
      dict set $table $key [list $slack $from $to]
    }
  }
}
foreach {label table} {"setup slack" clock_slack "unit slack" unit_slack} {
  dict for {key worst} [set $table] {
    lassign $worst slack from to
    puts "cll: $label $key [format %.1f $slack] from $from to $to"
  }
}

# Worst setup slack at WC, for run.sh to check
set worst_ends [find_timing_paths -path_delay max -corner WC -sort_by_slack -group_path_count 1]
if {[llength $worst_ends] > 0} {
  puts "cll: worst setup slack WC [format %.1f [get_property [lindex $worst_ends 0] slack]]"
} else {
  puts "cll: no constrained path"
}
