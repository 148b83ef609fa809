#!/usr/bin/env bash
# usage: tools/equiv.sh OUT SYNTH_DIR PNR_DIR TOP DEFINES THREADS BUDGET_S SOURCES..
set -u

out=$1
synth_dir=$2
pnr_dir=$3
top=$4
defines=${5//,/ }
threads=$6
budget=$7
shift 7
sources=("$@")

clocks="'clk_i', 'bclk_i'"
report=$out/report.txt
failures=0

fail() {
  echo "equiv: $*" >&2
  failures=$((failures + 1))
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "equiv: FLOW_HOME must name the flow folder that holds platforms/asap7" >&2
  exit 1
fi
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || {
    echo "equiv: $tool is not on PATH" >&2
    exit 1
  }
done

synth_netlist=$synth_dir/$top.v
stages=$synth_dir/stages
routed_netlist=$pnr_dir/results/asap7/$top/base/6_final.v
for file in "$synth_netlist" "$stages/hints.lec" "$routed_netlist" "$pnr_dir/results/asap7/$top/base/1_2_yosys.v"; do
  if [ ! -s "$file" ]; then
    echo "equiv: $file is missing, run make pnr first" >&2
    exit 1
  fi
done

rm -rf "$out"
mkdir -p "$out/reference"
out=$(realpath "$out")
export TMPDIR=/tmp

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_2048x39.lib"
  "$lib_dir/fakeram7_128x64.lib"
)

# reference: the RTL as synthesis reads it, word-level and unoptimised
ref_words=(--top "$top" --ignore-assertions)
for lib in "${libs[@]}"; do
  ref_words+=(--lib "$lib")
done
for define in $defines; do
  ref_words+=(-D "$define")
done
files=()
for source in "${sources[@]}"; do
  case $source in
    *.f) mapfile -t -O ${#files[@]} files < <(grep -v '^\s*\(#\|//\|$\)' "$source") ;;
    *) files+=("$source") ;;
  esac
done
gatesyn ref "${ref_words[@]}" --findings "$out/reference/findings.txt" \
  -o "$out/reference/ref.v" "${files[@]}" > "$out/reference/gatesyn.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -s "$out/reference/ref.v" ] || [ ! -f "$out/reference/ref.v.boxes" ]; then
  tail -20 "$out/reference/gatesyn.log" >&2
  echo "equiv: gatesyn ref ended with $status, log in $out/reference/gatesyn.log" >&2
  exit 1
fi

# findings that decide the job: x in the RTL needs dont_care, and some kinds are refused
kinds=$(awk '{ print $1 }' "$out/reference/findings.txt" | sort -u | tr '\n' ' ')
golden_x=free
for kind in x undriven full_case parallel_case; do
  if grep -q "^$kind " "$out/reference/findings.txt"; then
    golden_x=dont_care
  fi
done
for kind in z latch stop; do
  if grep -q "^$kind " "$out/reference/findings.txt"; then
    fail "the reference has findings of kind $kind, which this job does not cover"
  fi
done

# the netlist that was laid out must be the one whose stages guide the proof
if ! cmp -s "$synth_netlist" "$pnr_dir/results/asap7/$top/base/1_2_yosys.v"; then
  fail "the layout in $pnr_dir was made from another synthesis than $synth_dir"
fi

{
  echo "Equivalence of $top netlists with the RTL, ${#files[@]} source files, defines $defines"
  echo "reference findings by kind: $kinds"
  echo "clocks: $clocks"
  echo "job: mode replace, golden_x $golden_x, control_rule off, coarse cells,"
  echo "  hints from the synthesis stages, wall budget $budget s, $threads threads"
  echo "not checked under control_rule off: glitches on clocks and resets, and clock-domain crossings"
} > "$report"

# one job per netlist, run in its own folder with the inputs one folder below
prove() {
  local name=$1
  local netlist=$2
  local folder=$out/$name
  mkdir -p "$folder/in"
  cp "$out/reference/ref.v" "$out/reference/ref.v.boxes" "$folder/in/"
  cp "$netlist" "$folder/in/net.v"
  cp -r "$stages" "$folder/in/stages"
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    printf "liberty_files: ["
    local separator=""
    for lib in "${libs[@]}"; do
      printf "%s'%s'" "$separator" "$lib"
      separator=", "
    done
    echo "]"
    echo "mode: replace"
    echo "golden_x: $golden_x"
    echo "coarse_cells: true"
    echo "clock: [$clocks]"
    echo "control_rule: off"
    echo "hints: ['in/stages']"
    echo "report_json: 'report.json'"
    echo "log_file: 'eqcheck.log'"
    echo "budget_wall_s: $budget"
    echo "threads: $threads"
  } > "$folder/job.yaml"

  local start
  start=$(date +%s)
  (cd "$folder" && timeout $((budget + 300)) eqcheck --config job.yaml > run.log 2>&1)
  local status=$?
  local seconds=$(($(date +%s) - start))
  local verdict
  verdict=$(python3 -c '
import json, sys
report = json.load(open(sys.argv[1]))
points = report["designs"][1]["compare_points"]
print(report["verdict"], report["exit_code"], points["collected"], points["open"], points["broken"])
print(report["claim"])
' "$folder/report.json" 2> /dev/null)
  local word code points open broken
  read -r word code points open broken <<< "$(echo "$verdict" | head -1)"
  {
    echo
    echo "$name netlist: $netlist"
    echo "  exit $status after $seconds s, verdict ${word:-NONE}, $points compare points in the netlist, ${open:-?} open, ${broken:-?} broken"
    echo "$verdict" | sed -n '2p' | fold -s -w 100 | sed 's/^/  /'
  } >> "$report"
  if [ $status -ne 0 ] || [ "${word:-}" != EQUIVALENT ] || [ "${code:-}" != 0 ]; then
    grep -m3 'Verdict:' "$folder/eqcheck.log" "$folder/run.log" 2> /dev/null | sed 's/^/  /' >> "$report"
    fail "$name netlist not proved equal to the RTL (exit $status, verdict ${word:-none})"
  fi
  echo "equiv: $name netlist ${word:-no verdict} (exit $status) in $seconds s"
}

prove synthesized "$synth_netlist"
prove routed "$routed_netlist"

echo "equivalence report: $report"
if [ $failures -ne 0 ]; then
  echo "equiv: $failures failures" >&2
  exit 1
fi
