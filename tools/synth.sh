#!/usr/bin/env bash
# ============================================================================
# synth.sh : gatesyn runs of units or the whole design
# ============================================================================

# usage: tools/synth.sh OUT_DIR SDC FILE_LIST TOP[:EXTRA_SOURCES]..
set -u

out_root=$1
sdc_file=$2
file_list=$3
shift 3

threads=${SYNTH_THREADS:-$(nproc)}
platform_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}

# ----------------------------------------------------------------------------
# Platform libraries
# ----------------------------------------------------------------------------

# Take the corner files and excluded cells from the platform's own settings.
platform_value() {
  make -s --no-print-directory -f - PLATFORM_DIR="$platform_dir" <<EOF
include \$(PLATFORM_DIR)/config.mk
print: ; @echo \$($1)
EOF
}

LIB_SLOW=$(platform_value WC_NLDM_LIB_FILES)
LIB_FAST=$(platform_value BC_NLDM_LIB_FILES)
DONT_USE=$(platform_value DONT_USE_CELLS)
# one timing corner only, so the macros are timed alike at both
LIB_MACROS=$(ls "$platform_dir"/lib/NLDM/fakeregfile_*.lib 2>/dev/null)
export LIB_SLOW LIB_FAST DONT_USE LIB_MACROS

if [ -z "$LIB_SLOW" ] || [ -z "$LIB_FAST" ] || [ -z "$LIB_MACROS" ]; then
  echo "synth: no corner libraries found under $platform_dir" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------

mkdir -p "$out_root"
status=0
tops=()

for job in "$@"; do
  top=${job%%:*}
  extra=${job#*:}
  [ "$extra" = "$job" ] && extra=""
  run_dir=$out_root/$top
  rm -rf "$run_dir"
  mkdir -p "$run_dir"
  tops+=("$top")

  echo "synth: $top"
  if ! gatesyn tools/synth.tcl "$top" "$run_dir" "$sdc_file" "$threads" \
       "$file_list" $extra > "$run_dir/synth.log" 2>&1; then
    echo "synth: $top failed, see $run_dir/synth.log" >&2
    grep -m 3 "ERROR" "$run_dir/synth.log" >&2
    status=1
    continue
  fi

  if ! HOLD_TOP=$top HOLD_DIR=$run_dir HOLD_SDC=$sdc_file \
       sta -no_init -no_splash -exit tools/hold.tcl > "$run_dir/hold.log" 2>&1 \
     || [ ! -s "$run_dir/hold.txt" ]; then
    echo "synth: hold timing of $top failed, see $run_dir/hold.log" >&2
    status=1
  fi
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

python3 tools/synth_table.py "$out_root" "${tops[@]}" | tee "$out_root/summary.txt"
exit $status
