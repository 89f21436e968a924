# ============================================================================
# synth.tcl : gatesyn synthesis of one module at the slow corner
# ============================================================================

lassign $argv top out_dir sdc_file threads
set sources [lrange $argv 4 end]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

read_liberty -dont_use $env(DONT_USE) {*}$env(LIB_SLOW)

# The register-file macros come after the standard cells, whose library sets
# the time unit.
read_liberty {*}$env(LIB_MACROS)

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

# The RAM wrapper instantiates the register-file macros, which link to their
# Liberty cells.
# top parameters of a reduced build, as NAME=VALUE pairs joined by commas
set parameter_words {}
if {[info exists env(SYNTH_PARAMS)] && $env(SYNTH_PARAMS) ne ""} {
  foreach pair [split $env(SYNTH_PARAMS) ,] {
    lappend parameter_words -parameter $pair
  }
}

read_rtl -top $top -boxes_by_parameters {*}$parameter_words {*}$read_words
set_thread_count $threads
read_sdc $sdc_file

# Each data pin of a macro loads 5 fF and a tiled RAM sends every word to
# all of its rows, so such nets are buffered here rather than left to layout.
set_layout_estimate -figures {pin_trees 4}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

# The same inputs give the same netlist at any thread count. SYNTH_SEED
# draws the gate order anew (0 is the default order), which measures how far
# a change of the text can move the figures.
set seed 0
if {[info exists env(SYNTH_SEED)] && $env(SYNTH_SEED) ne ""} {
  set seed $env(SYNTH_SEED)
}

# Synthesis aims at every clock less SYNTH_MARGIN ps of setup uncertainty,
# because another gate order moves the slack under ideal clocks by about
# 100 ps. The reports below time the plain constraints.
set margin 100
if {[info exists env(SYNTH_MARGIN)] && $env(SYNTH_MARGIN) ne ""} {
  set margin $env(SYNTH_MARGIN)
}
puts "synth: setup margin $margin ps"
if {$margin > 0} {
  set_clock_uncertainty -setup $margin [all_clocks]
}

# The whole default build takes high effort (SYNTH_EFFORT), which buffers
# the fan-out of the register port's decode where medium effort left it
# 115 ps short under ideal clocks. The units keep medium effort.
set effort medium
if {[info exists env(SYNTH_EFFORT)] && $env(SYNTH_EFFORT) ne ""} {
  set effort $env(SYNTH_EFFORT)
}
puts "synth: effort $effort"

# The inner stages guide the equivalence check and leave the netlist as it is.
synthesize -effort $effort -seed $seed -stages $out_dir/stages

if {$margin > 0} {
  unset_clock_uncertainty [all_clocks]
}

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

# Paths that each clock captures from the others, of which only the
# Gray-coded crossings are timed
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  set others {}
  foreach other [all_clocks] {
    if {[get_full_name $other] ne $name} {
      lappend others $other
    }
  }
  if {[llength $others] > 0} {
    report_checks -from $others -to $clock -path_count 4 > $out_dir/crossing_$name.rpt
  }
}

# worst paths out of and into the macros
set macros [get_cells -hierarchical -quiet -filter "is_macro"]
if {[llength $macros] > 0} {
  report_checks -from $macros -path_count 10 > $out_dir/macro_out.rpt
  report_checks -to $macros -path_count 10   > $out_dir/macro_in.rpt
}

write_netlist $out_dir/$top.v
