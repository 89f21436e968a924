#!/usr/bin/env bash
# ============================================================================
# lec.sh : eqcheck of routed netlists against their source
# ============================================================================

# usage: tools/lec.sh LEC_DIR PNR_DIR SYNTH_DIR TOP:VARIANT[:PARAMS]..
# PARAMS are name=value pairs joined by commas, passed to the source's top.
set -u

lec_root=$(realpath -m "$1")
pnr_root=$(realpath "$2")
synth_root=$(realpath "$3")
shift 3

repo=$(pwd)
platform_dir=${PLATFORM_DIR:-$FLOW_HOME/platforms/asap7}
lib_dir=$platform_dir/lib/NLDM
wall_budget=${LEC_WALL_S:-2400}
threads=${LEC_THREADS:-2}

# slow-corner cells and the register-file macros, as in synthesis
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeregfile_32x46.lib"
  "$lib_dir/fakeregfile_64x64.lib"
)
for lib in "${libs[@]}"; do
  if [ ! -f "$lib" ]; then
    echo "lec: missing library $lib" >&2
    exit 1
  fi
done

status=0
summary=()

for job in "$@"; do
  IFS=: read -r top variant params <<< "$job"
  run_dir=$lec_root/$variant
  netlist=$pnr_root/results/asap7/$top/$variant/6_final.v
  # the stages of the same build, then of any build of the top
  stages=$synth_root/$variant/$top/stages
  [ -d "$stages" ] || stages=$(ls -d "$synth_root"/*/"$top"/stages 2>/dev/null | head -n 1)

  rm -rf "$run_dir"
  mkdir -p "$run_dir/in"

  if [ ! -f "$netlist" ] || [ -z "$stages" ]; then
    echo "lec: $variant has no routed netlist or no synthesis stages" >&2
    summary+=("$variant missing")
    status=1
    continue
  fi

  # ------------------------------------------------------------------------
  # Reference and inputs
  # ------------------------------------------------------------------------

  lib_args=()
  for lib in "${libs[@]}"; do
    lib_args+=(--lib "$lib")
  done
  param_args=()
  if [ -n "$params" ]; then
    IFS=, read -r -a pairs <<< "$params"
    for pair in "${pairs[@]}"; do
      param_args+=(-G "$pair")
    done
  fi

  sources=(-f rtl/mtsu.f)
  [ "$top" = mtsu_build ] && sources+=(syn/mtsu_build.sv)

  if ! gatesyn ref --top "$top" "${lib_args[@]}" "${param_args[@]}" \
       --boxes-by-parameters \
       -o "$run_dir/in/ref.v" --findings "$run_dir/in/ref.findings" \
       "${sources[@]}" > "$run_dir/ref.log" 2>&1; then
    echo "lec: reference of $variant failed, see $run_dir/ref.log" >&2
    summary+=("$variant reference-failed")
    status=1
    continue
  fi
  cp "$netlist" "$run_dir/in/net.v"
  cp -r "$stages" "$run_dir/in/st"

  # every clock port bit of the netlist
  clocks=$(python3 - "$run_dir/in/net.v" "$top" <<'PY'
import re, sys
text = open(sys.argv[1]).read()
body = re.search(r"module\s+" + sys.argv[2] + r"\b(.*?)endmodule", text, re.S).group(1)
names = []
for width, name in re.findall(r"^\s*input\s*(\[[0-9]+:[0-9]+\])?\s*(clk|lane_clk)\s*;", body, re.M):
    if width:
        high, low = (int(v) for v in width[1:-1].split(":"))
        names += [f"'{name}[{i}]'" for i in range(min(low, high), max(low, high) + 1)]
    else:
        names.append(f"'{name}'")
print(", ".join(names))
PY
)

  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    printf "'%s', " "${libs[@]:0:${#libs[@]}-1}"
    printf "'%s']\n" "${libs[-1]}"
    echo "mode: replace"
    echo "golden_x: dont_care"
    echo "coarse_cells: true"
    echo "clock: [$clocks]"
    echo "control_rule: off"
    echo "hints: ['in/st']"
    echo "threads: $threads"
    echo "budget_wall_s: $wall_budget"
    echo "report_json: report.json"
    echo "log_file: eqcheck.log"
  } > "$run_dir/job.yaml"

  # ------------------------------------------------------------------------
  # Check
  # ------------------------------------------------------------------------

  echo "lec: $variant ($top)"
  start=$(date +%s)
  (cd "$run_dir" && eqcheck --config job.yaml > run.log 2>&1)
  result=$?
  end=$(date +%s)
  echo "exit $result wall_s $((end - start))" > "$run_dir/result.txt"

  case $result in
    0) word=equivalent ;;
    1) word=different ;;
    2) word=undecided ;;
    *) word="refused($result)" ;;
  esac
  summary+=("$variant $word $((end - start))s")
  [ $result -eq 0 ] || status=1
  cd "$repo"
done

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

printf "%s\n" "${summary[@]}" | tee "$lec_root/summary.txt"
exit $status
