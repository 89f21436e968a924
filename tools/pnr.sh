#!/usr/bin/env bash
# ============================================================================
# pnr.sh : laypnr layout of one netlist under the stock flow
# ============================================================================

# usage: tools/pnr.sh WORK_DIR VARIANT TOP NETLIST CONFIG
set -u

work_dir=$(realpath -m "$1")
variant=$2
top=$3
netlist=$(realpath "$4")
config=$(realpath "$5")

cores=${PNR_CORES:-4}
layout_exe=${PNR_EXE:-$(command -v laypnr)}

if [ -z "$layout_exe" ] || [ ! -x "$layout_exe" ]; then
  echo "pnr: laypnr not found" >&2
  exit 1
fi
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: no flow in FLOW_HOME" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Flow
# ----------------------------------------------------------------------------

# A run starts clean, so no stage of an earlier netlist is taken over.
for kind in logs objects reports results; do
  rm -rf "$work_dir/$kind/asap7/$top/$variant"
done
mkdir -p "$work_dir/logs/asap7/$top/$variant"
log=$work_dir/logs/asap7/$top/$variant/flow.log

echo "pnr: $variant ($top), log in $log"
start=$(date +%s)
make --no-print-directory -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$config" \
  DESIGN_NAME="$top" \
  FLOW_VARIANT="$variant" \
  WORK_HOME="$work_dir" \
  SYNTH_NETLIST_FILES="$netlist" \
  OPENROAD_EXE="$layout_exe" \
  NUM_CORES="$cores" \
  finish > "$log" 2>&1
status=$?
end=$(date +%s)

echo "wall_s $((end - start))" > "$work_dir/logs/asap7/$top/$variant/wall.txt"
echo "status $status" >> "$work_dir/logs/asap7/$top/$variant/wall.txt"
if [ $status -ne 0 ]; then
  echo "pnr: $variant failed after $((end - start)) s, see $log" >&2
  grep -m 5 -E "^\[?ERROR|Error" "$log" >&2
fi
exit $status
