#!/usr/bin/env bash
# Builds the testbenches with Verilator, runs the listed tests and merges their coverage.
# usage: dv/coverage/run.sh BUILD_DIR SEED [TEST]
# With TEST, only that test runs and no coverage report is made.
set -u
build=$1
seed=$2
only=${3:-}
jobs=${JOBS:-3}
here=$(dirname "$0")

fail() {
  echo "coverage: $*" >&2
  exit 1
}

for tool in verilator verilator_coverage python3; do
  command -v "$tool" > /dev/null || fail "$tool is not on PATH"
done

mkdir -p "$build/runs" "$build/obj"
lists=$(ls dv/tests/*.list 2> /dev/null)
[ -n "$lists" ] || fail "no test lists in dv/tests"

# name, file list, top, plusargs
grep -hv '^\s*\(#\|$\)' $lists > "$build/all.txt"
if [ -n "$only" ]; then
  awk -v t="$only" '$1 == t' "$build/all.txt" > "$build/run.txt"
else
  cp "$build/all.txt" "$build/run.txt"
fi
[ -s "$build/run.txt" ] || fail "no test named '$only'"

# one model per file list and top; the top-level testbench reads the RTL list too
build_model() {
  local list=$1 top=$2
  local name
  name=$(echo "$list" | tr '/.' '__')
  local dir="$build/obj/$name"
  local sources=(-f "$list")
  case "$list" in dv/unit/*) ;; *) sources=(-f rtl/bmcr.f -f "$list") ;; esac
  echo "build $top from $list"
  local start=$SECONDS
  if ! verilator --binary --timing --assert --coverage-line --coverage-user \
    -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    --x-assign unique --x-initial unique -fno-dedup --unroll-stmts 100 \
    --output-split 20000 --output-split-cfuncs 2000 --build-jobs "$jobs" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --top-module "$top" --Mdir "$dir" -o "V$top" \
    "$here/bmcr_cover.vlt" "${sources[@]}" > "$dir.log" 2>&1; then
    tail -n 30 "$dir.log" >&2
    fail "build of $top from $list failed, log $dir.log"
  fi
  echo "built $top in $((SECONDS - start)) s"
}

awk '{print $2, $3}' "$build/run.txt" | sort -u > "$build/models.txt"
while read -r list top; do
  build_model "$list" "$top" || exit 1
done < "$build/models.txt"

# a post=SCRIPT word names a Python check that reads the test's output folder,
# and state=random starts every flop of the design from a random value
run_one() {
  local name=$1 list=$2 top=$3
  shift 3
  local out="$BUILD/runs/$name"
  local log="$out/sim.log"
  local model
  model="$BUILD/obj/$(echo "$list" | tr '/.' '__')/V$top"
  local post=""
  local args=()
  for word in "$@"; do
    case "$word" in
      post=*) post=${word#post=} ;;
      state=random) args+=("+verilator+rand+reset+2") ;;
      *) args+=("$word") ;;
    esac
  done
  rm -rf "$out"
  mkdir -p "$out"
  timeout "${TEST_TIMEOUT:-900}" "$model" +verilator+seed+"$SEED" +verilator+error+limit+100 \
    +verilator+coverage+file+"$out/coverage.dat" \
    +SEED="$SEED" +TEST="$name" +OUTDIR="$out" "${args[@]}" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && [ -n "$post" ]; then
    python3 "$post" "$out" "$name" >> "$log" 2>&1
    rc=$?
  fi
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log" && [ -s "$out/coverage.dat" ]; then
    echo "pass $name"
  else
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one
export BUILD=$build SEED=$seed

tr '\n' '\0' < "$build/run.txt" |
  xargs -0 -P "$jobs" -I{} bash -c 'run_one $1' _ {} | sort -k2 > "$build/results.txt"
cat "$build/results.txt"
passed=$(grep -c '^pass ' "$build/results.txt")
failed=$(grep -c '^FAIL ' "$build/results.txt")
echo "verilator: $passed passed, $failed failed"
[ -n "$only" ] && { [ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]; exit $?; }

# merge every run that wrote coverage, then judge the figures and the cover points
mapfile -t data < <(ls "$build"/runs/*/coverage.dat 2> /dev/null)
[ "${#data[@]}" -gt 0 ] || fail "no coverage data was written"
verilator_coverage -write "$build/merged.dat" "${data[@]}" || fail "merge failed"
verilator_coverage -write-info "$build/merged.info" "$build/merged.dat" || fail "info export failed"
python3 "$here/report.py" "$build/merged.dat" "$build/merged.info" "$here/exclusions.txt" \
  dv/tb/bmcr_tb_cover.sv | tee "$build/report.txt"
report_rc=${PIPESTATUS[0]}

[ "$failed" -eq 0 ] || fail "$failed tests failed under Verilator"
[ "$report_rc" -eq 0 ] || fail "coverage below target or a cover point missed"
echo "coverage: pass"
