# ============================================================================
# signoff_report.tcl : per-corner timing and routing figures
# ============================================================================

# Runs at the end of the final report, on the extracted parasitics, and
# writes one file of plain key and value lines for the summary table.

set report_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set die [$block getDieArea]

puts $report_file "cells $cells"
puts $report_file "macros $macros"
puts $report_file [format "cell_area_um2 %.1f" $cell_area]
puts $report_file [format "macro_area_um2 %.1f" $macro_area]
puts $report_file [format "core_area_um2 %.1f" $core_area]
puts $report_file [format "die_um %.2f %.2f" \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $report_file [format "utilization_pct %.1f" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins must carry a routed wire.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $report_file "signal_nets $signal_nets"
puts $report_file "routed_nets $routed_nets"

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

# Slack is kept in the time unit of the libraries (ps).
foreach corner $::env(CORNERS) {
  puts $report_file [format "setup_wns %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report_file [format "setup_tns %s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $report_file [format "hold_wns %s %.1f" $corner [worst_slack -min -corner $corner]]
  puts $report_file [format "hold_tns %s %.1f" $corner [total_negative_slack -min -corner $corner]]
}
close $report_file

# failing paths by corner, one line each
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 100 -endpoint_path_count 1 -format end \
      > $::env(REPORTS_DIR)/6_failing_${delay}_$corner.rpt
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -fields {slew capacitance fanout} \
      > $::env(REPORTS_DIR)/6_paths_${delay}_$corner.rpt
  }
}
