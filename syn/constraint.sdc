# Caddis-LL timing constraints, ASAP7 (times in ps)

# 360 MHz and 250 MHz. The flow passes the first clk_period setting to ABC as
# its delay target.
set clk_period 2777.777
set lane_period 4000

# Clock and reset ports
#
# Every port is timed against the clock of the logic behind it. In cll_link
# the PHY data ports, the reset request and the lane reset belong to the lane
# clock, while lock, signal detect and the reset acknowledge go straight into
# core synchronizers, so they belong to the core clock like every other port.
# Laid out alone, the reset and crossing block cll_link_sync also drives the
# released lane reset (lane_rst_no) from a lane clock flop.
# A unit without lane_clk_i (the link training) has every port on the core
# clock. The async FIFO laid out alone has a write clock and a read clock in
# place of clk_i and lane_clk_i. CLL_WRITE_CLOCK (core or lane) says which of
# the two is the core clock, and the ports of the lane clock's side go with it.
set core_clock_name clk_i
set lane_clock_name lane_clk_i
set lane_port_patterns {phy_tx_* phy_rx_* phy_rst_req_o* lane_rst_ni lane_rst_no}
set reset_names {rst_ni lane_rst_ni}
if {[llength [get_ports -quiet wclk_i]] > 0} {
  set write_clock {}
  if {[info exists ::env(CLL_WRITE_CLOCK)]} {
    set write_clock $::env(CLL_WRITE_CLOCK)
  }
  if {$write_clock eq "core"} {
    set core_clock_name wclk_i
    set lane_clock_name rclk_i
    set lane_port_patterns {r*}
  } elseif {$write_clock eq "lane"} {
    set core_clock_name rclk_i
    set lane_clock_name wclk_i
    set lane_port_patterns {w*}
  } else {
    error "CLL_WRITE_CLOCK must be core or lane for a design with a wclk_i port"
  }
  set reset_names {wrst_ni rrst_ni}
} elseif {[llength [get_ports -quiet clk_i]] == 0} {
  # A part on the lane clock alone (the transmit adapter's cll_lane_tx_phy)
  # has every port on that clock
  set lane_port_patterns {*}
}

proc cll_on_lane_side {name patterns} {
  foreach pattern $patterns {
    if {[string match $pattern $name]} {
      return 1
    }
  }
  return 0
}

# Clocks
create_clock -name core_clk -period $clk_period [get_ports $core_clock_name]
set lane_clock_port [get_ports -quiet $lane_clock_name]
if {[llength $lane_clock_port] > 0} {
  create_clock -name lane_clk -period $lane_period $lane_clock_port
}

# Port groups. Without a lane clock every port belongs to the core clock.
set reset_ports [get_ports -quiet $reset_names]
if {[llength $lane_clock_port] == 0} {
  set lane_port_patterns {}
}
set core_inputs {}
set lane_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name eq $core_clock_name || $name eq $lane_clock_name} {
    continue
  }
  if {[cll_on_lane_side $name $lane_port_patterns]} {
    lappend lane_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
set lane_outputs {}
foreach port [all_outputs] {
  if {[cll_on_lane_side [get_full_name $port] $lane_port_patterns]} {
    lappend lane_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Reference flop of a clock, or none if no flop takes that clock
#
# CTS balances every flop of a clock to one insertion delay within its skew,
# and the latencies are unknown when this file is read after synthesis, so we
# take the first flop by instance name to keep the choice repeatable.
proc cll_reference_pin {clock} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock $clock -clock_pins] {
    lappend names [get_full_name $pin]
  }
  return [lindex [lsort -dictionary $names] 0]
}

# Port delays, a fifth of the period outside at most
#
# Inside cll_link every core input is launched by a flop of a neighbouring unit
# on the same clock tree, and we assume the same of the PHY for the lane
# inputs. A unit laid out alone therefore takes its input delays from the clock
# arrival at a flop of its own (Synthesis and layout, Constraints). Before the
# clock is propagated that arrival is the ideal edge.
set core_reference [cll_reference_pin core_clk]
set core_input_options [list -clock core_clk]
if {$core_reference ne {}} {
  lappend core_input_options -reference_pin [get_pins $core_reference]
}
if {[llength $core_inputs] > 0} {
  set_input_delay {*}$core_input_options -max [expr {0.2 * $clk_period}] $core_inputs
  set_input_delay {*}$core_input_options -min [expr {0.025 * $clk_period}] $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock core_clk -max [expr {0.2 * $clk_period}] $core_outputs
  set_output_delay -clock core_clk -min 0 $core_outputs
}
if {[llength $lane_clock_port] > 0} {
  if {[llength $lane_inputs] > 0} {
    set lane_input_options [list -clock lane_clk]
    set lane_reference [cll_reference_pin lane_clk]
    if {$lane_reference ne {}} {
      lappend lane_input_options -reference_pin [get_pins $lane_reference]
    }
    set_input_delay {*}$lane_input_options -max [expr {0.2 * $lane_period}] $lane_inputs
    set_input_delay {*}$lane_input_options -min [expr {0.025 * $lane_period}] $lane_inputs
  }
  if {[llength $lane_outputs] > 0} {
    set_output_delay -clock lane_clk -max [expr {0.2 * $lane_period}] $lane_outputs
    set_output_delay -clock lane_clk -min 0 $lane_outputs
  }
}

# Reset ports assert asynchronously and are released through cll_rst_sync,
# so no path from them to a reset pin has a timing requirement. The lane reset
# also enters a core synchronizer as data, which the crossing bound below
# times like any other crossing.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports -to [all_registers -async_pins]
}

# Clock crossing. The two clocks are asynchronous, and every crossing ends in a
# cll_sync first stage or is an async FIFO word that the Gray pointers guard.
if {[llength $lane_clock_port] > 0} {
  # We bound the crossing paths to one core period without clock latency
  # instead of cutting them, because a clock group or false path would
  # override the bound and leave the Gray pointer skew unconstrained.
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks core_clk] -to [get_clocks lane_clk]
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks lane_clk] -to [get_clocks core_clk]

  # Hold has no meaning between unrelated clocks, and the synchronizer or the
  # Gray pointers take care of a word that changes at the capturing edge.
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks lane_clk]
  set_false_path -hold -from [get_clocks lane_clk] -to [get_clocks core_clk]
}

# Before placement the reset nets are one unbuffered driver each, so the timing
# report after synthesis sets CLL_PRE_PLACEMENT and checks data pins only.
# The layout flow leaves it unset, and recovery and removal are timed from
# placement on, once the reset trees are buffered.
if {[info exists ::env(CLL_PRE_PLACEMENT)] && $::env(CLL_PRE_PLACEMENT)} {
  set_false_path -to [all_registers -async_pins]
}
