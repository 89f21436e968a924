# ============================================================================
# hold.tcl : fast-corner hold timing of a synthesized netlist
# ============================================================================

# The synthesis tool times setup only, so hold is timed here by OpenSTA on
# the fast-corner libraries (LIB_FAST). It takes no script words, so the
# netlist is named by HOLD_TOP, HOLD_DIR and HOLD_SDC. The register-file
# macros have one corner, read after the cells.

set top      $env(HOLD_TOP)
set out_dir  $env(HOLD_DIR)
set sdc_file $env(HOLD_SDC)

foreach lib_file [concat $env(LIB_FAST) $env(LIB_MACROS)] {
  read_liberty $lib_file
}
read_verilog $out_dir/$top.v
link_design $top
read_sdc $sdc_file

report_checks -path_delay min -group_path_count 10 > $out_dir/hold_paths.rpt

# hold of the paths that each clock captures from the others, as the
# crossing reports of synthesis give their setup
foreach clock [all_clocks] {
  set others {}
  foreach other [all_clocks] {
    if {[get_full_name $other] ne [get_full_name $clock]} {
      lappend others $other
    }
  }
  if {[llength $others] > 0} {
    report_checks -path_delay min -from $others -to $clock -group_path_count 4 \
      > $out_dir/hold_crossing_[get_full_name $clock].rpt
  }
}

set summary [open $out_dir/hold.txt w]
# the query answers in seconds
puts $summary "whs [expr {[sta::worst_slack_cmd min] * 1e12}]"
close $summary
