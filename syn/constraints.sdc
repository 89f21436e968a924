# ============================================================================
# constraints.sdc : clocks and port timing of Melfi-TSU
# ============================================================================

# Times are in ps, the time unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

# core, time and stream clock, 575 MHz
set core_period 1739
# recovered lane clock, 402.83203125 MHz
set lane_period 2482

create_clock -name clk -period $core_period [get_ports clk]

# One clock per lane clock bit. The top level flattens lane_clk to one bit per
# lane, port-major, and the lane front end alone has a scalar lane_clk.
set lane_clocks {}
set lane_indexes {}
foreach port [get_ports -quiet lane_clk*] {
  set name [get_full_name $port]
  if {![regexp {\[([0-9]+)\]$} $name -> index]} {
    set index 0
  }
  create_clock -name lane_clk_$index -period $lane_period $port
  lappend lane_clocks lane_clk_$index
  lappend lane_indexes $index
}

# ----------------------------------------------------------------------------
# Clock groups
# ----------------------------------------------------------------------------

# Every lane clock is asynchronous to the core clock and to the other lanes.
# Crossings use the two-flop synchronizers and Gray-pointer FIFOs only, whose
# own timing is bounded by design rather than by a path constraint.
if {[llength $lane_clocks] > 0} {
  set groups [list -group [get_clocks clk]]
  foreach lane_clock $lane_clocks {
    lappend groups -group [get_clocks $lane_clock]
  }
  set_clock_groups -asynchronous -name core_lane_async {*}$groups
}

# ----------------------------------------------------------------------------
# Reset inputs
# ----------------------------------------------------------------------------

# Resets assert asynchronously and are released through mtsu_rst_sync in the
# clock domain that they reset, so the ports themselves carry no timed path.
set reset_ports [get_ports -quiet {rst_n lane_rst_n*}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# The PPS input is asynchronous and enters only the synchronizer wrappers of
# the reference capture unit. Its phase is measured by the time-to-digital
# code, not by this path.
set async_ports [get_ports -quiet {pps_in}]
if {[llength $async_ports] > 0} {
  set_false_path -from $async_ports
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Outside logic is taken to use half of each cycle at most (max) and a fifth
# at least (min). The minimum keeps hold at the ports checked at the fast
# corner without assuming a zero-delay neighbour.
set max_share 0.5
set min_share 0.2

# lane inputs and the lane cycle count, in their own lane clock
set lane_ports {}
foreach index $lane_indexes {
  set inputs [get_ports -quiet "lane_valid\[$index\]"]
  if {[llength $inputs] == 0} {
    set inputs [get_ports -quiet lane_valid]
  }
  for {set bit 0} {$bit < 64} {incr bit} {
    lappend inputs {*}[get_ports -quiet "lane_data\[[expr {64 * $index + $bit}]\]"]
  }
  set_input_delay -clock lane_clk_$index -max [expr {$max_share * $lane_period}] $inputs
  set_input_delay -clock lane_clk_$index -min [expr {$min_share * $lane_period}] $inputs
  lappend lane_ports {*}$inputs

  set outputs [get_ports -quiet lane_gray*]
  if {[llength $outputs] > 0} {
    set_output_delay -clock lane_clk_$index -max [expr {$max_share * $lane_period}] $outputs
    set_output_delay -clock lane_clk_$index -min [expr {$min_share * $lane_period}] $outputs
    lappend lane_ports {*}$outputs
  }
}

# every other port in the core clock
set lane_names {}
foreach port $lane_ports {
  lappend lane_names [get_full_name $port]
}
set reset_names {}
foreach port $reset_ports {
  lappend reset_names [get_full_name $port]
}

set core_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[lsearch -exact $lane_names $name] < 0 && [lsearch -exact $reset_names $name] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $lane_names [get_full_name $port]] < 0} {
    lappend core_outputs $port
  }
}

if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk -max [expr {$max_share * $core_period}] $core_inputs
  set_input_delay -clock clk -min [expr {$min_share * $core_period}] $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk -max [expr {$max_share * $core_period}] $core_outputs
  set_output_delay -clock clk -min [expr {$min_share * $core_period}] $core_outputs
}
