# ============================================================================
# synth.tcl : gatesyn synthesis of one module at the slow corner
# ============================================================================

lassign $argv top out_dir sdc_file threads
set sources [lrange $argv 4 end]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

read_liberty -dont_use $env(DONT_USE) {*}$env(LIB_SLOW)
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

# file lists and sources
set read_words {}
foreach word $sources {
  if {[string match *.f $word]} {
    set list_file [open $word]
    foreach line [split [read $list_file] "\n"] {
      set line [string trim $line]
      if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
        lappend read_words $line
      }
    }
    close $list_file
  } else {
    lappend read_words $word
  }
}

# The RAM wrapper is kept as a black box because it becomes a platform macro
# in layout, and its pins take the default macro timing. The clock gate
# becomes the library's integrated gate.
read_rtl -top $top -blackbox mtsu_ram_1r1w -blackbox mtsu_clk_gate -boxes_by_parameters \
  {*}$read_words
set_thread_count $threads
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

synthesize -effort medium

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

report_results                            > $out_dir/results.rpt
report_cell_usage -flat                   > $out_dir/cells.rpt
report_design_area                        > $out_dir/area.rpt
report_estimate -path_count 4             > $out_dir/estimate.rpt
report_memories                           > $out_dir/memories.rpt
report_checks -path_count 200 -format end > $out_dir/setup_ends.rpt

# worst paths by capturing clock
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_checks -to $clock -path_count 10 > $out_dir/setup_$name.rpt
  report_checks -from [all_registers -clock_pins] -to $clock -path_count 10 \
    > $out_dir/internal_$name.rpt
}

write_netlist $out_dir/$top.v
