# Ports without a delay and endpoints without a check, for run.sh to fail on

# check_setup prints its findings and returns nothing useful, so we count the
# names it lists under each warning. Any warning we do not know fails too.
proc cll_report_unconstrained {} {
  with_output_to_variable text {
    check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay
  }
  set counts [dict create "inputs without delay" 0 "outputs without delay" 0 \
    "unconstrained endpoints" 0 "unknown warnings" 0]
  set key {}
  set listed 0
  foreach line [split $text "\n"] {
    if {[regexp {^Warning: There (is|are) ([0-9]+) (.*)$} $line -> verb count what]} {
      if {[string match "input port* missing set_input_delay*" $what]} {
        set key "inputs without delay"
      } elseif {[string match "output port* missing set_output_delay*" $what]} {
        set key "outputs without delay"
      } elseif {[string match "unconstrained endpoint*" $what]} {
        set key "unconstrained endpoints"
      } else {
        set key "unknown warnings"
      }
      dict incr counts $key $count
      set listed 0
      puts "cll: $line"
    } elseif {[string match "Warning*" $line]} {
      dict incr counts "unknown warnings"
      set key "unknown warnings"
      set listed 0
      puts "cll: $line"
    } elseif {$key ne {} && [string trim $line] ne {} && [incr listed] <= 20} {
      puts "cll:   [string trim $line]"
    }
  }
  dict for {label count} $counts {
    puts "cll: $label $count"
  }
}
