# Setup timing after synthesis at the slow corner, run through the flow's "make run"

source $::env(SCRIPTS_DIR)/load.tcl

# 1_2_yosys.sdc is a plain copy of constraint.sdc, so its pre-placement rule still applies
load_design 1_synth.odb 1_2_yosys.sdc

puts "cll: cells [llength [get_cells *]]"
puts "cll: macros [llength [get_cells -quiet -filter "ref_name =~ fake*" *]]"

report_checks -path_delay max -corner WC -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout cap slew} -digits 1
report_tns -digits 1
report_wns -digits 1

# Worst setup slack at WC, for run.sh to check
set worst_ends [find_timing_paths -path_delay max -corner WC -sort_by_slack -group_path_count 1]
if {[llength $worst_ends] > 0} {
  puts "cll: worst setup slack WC [format %.1f [get_property [lindex $worst_ends 0] slack]]"
} else {
  puts "cll: no constrained path"
}
