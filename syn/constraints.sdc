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
# Lane clock groups
# ----------------------------------------------------------------------------

# The lane clocks are asynchronous to each other, and no Gray-coded value
# passes between two lanes.
if {[llength $lane_clocks] > 1} {
  set groups {}
  foreach lane_clock $lane_clocks {
    lappend groups -group [get_clocks $lane_clock]
  }
  set_clock_groups -asynchronous -name lane_async {*}$groups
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
set lane_inputs [dict create]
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
  dict set lane_inputs lane_clk_$index $inputs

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

# ----------------------------------------------------------------------------
# Lane and core crossings
# ----------------------------------------------------------------------------

# Gray-coded values cross between each lane clock and the core clock: the
# lane cycle count into the tracker, the write and read pointers of the
# lane FIFO and the header error counts. The bits of a sample must settle
# within one core period of each other, or the synchronizer can see a value
# more than one code step away, so these paths are bounded to one core
# period at setup and to zero at hold, on the data path alone.
#
# The lane FIFO storage is read in the core clock once the write pointer
# has passed its two-stage synchronizer. Its paths are bounded alike, so the
# layout checks that a word settles within one core period, sooner than its
# pointer can arrive, instead of leaving the path false.
#
# Every other path between the two clocks is false. It ends in a one-bit
# synchronizer or in a toggle handshake whose data is held until
# acknowledged.
#
# A false path between the clocks would also cover, and outrank, these
# bounds. The exceptions therefore name the lane side of each crossing:
# its Gray registers, whose names hold "gray" (the counters and pointers
# that launch a code and the synchronizer that takes the read pointer),
# the FIFO storage, whose names hold "mem_q", and its other registers and
# inputs. Only lane registers are named, because synthesis keeps every
# register that a constraint names apart.
if {[llength $lane_clocks] > 0} {
  set core_clock [get_clocks clk]

  foreach lane_clock $lane_clocks {
    set gray {}
    set storage {}
    set other {}
    foreach register [all_registers -clock $lane_clock] {
      set name [get_full_name $register]
      if {[string match *gray* $name]} {
        lappend gray $register
      } elseif {[string match *mem_q* $name]} {
        lappend storage $register
      } else {
        lappend other $register
      }
    }

    if {[llength $gray] > 0} {
      set_max_delay -ignore_clock_latency $core_period -from $gray -to $core_clock
      set_min_delay -ignore_clock_latency 0 -from $gray -to $core_clock
      set_max_delay -ignore_clock_latency $core_period -from $core_clock -to $gray
      set_min_delay -ignore_clock_latency 0 -from $core_clock -to $gray
    }
    if {[llength $storage] > 0} {
      set_max_delay -ignore_clock_latency $core_period -from $storage -to $core_clock
      set_min_delay -ignore_clock_latency 0 -from $storage -to $core_clock
    }
    set_false_path -from [concat $other [dict get $lane_inputs $lane_clock]] -to $core_clock
    set_false_path -from $core_clock -to $other
  }
}
