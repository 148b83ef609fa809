#!/usr/bin/env bash
# Runs the test lists in the simulator and prints one summary line.
# usage: [TEST_LISTS=FILES] tools/run_tests.sh BUILD_DIR SEED [TEST]
set -u
build=$1
seed=$2
only=${3:-}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/tests"

# TEST_LISTS names lists outside the default set, such as the long runs kept out of CI
lists=${TEST_LISTS:-$(ls dv/tests/*.list 2>/dev/null)}
if [ -z "$lists" ]; then
  echo "no test lists in dv/tests" >&2
  exit 1
fi

# name, file list, top, plusargs
grep -hv '^\s*\(#\|$\)' $lists > "$build/tests/all.txt"
if [ -n "$only" ]; then
  awk -v t="$only" '$1 == t' "$build/tests/all.txt" > "$build/tests/run.txt"
else
  cp "$build/tests/all.txt" "$build/tests/run.txt"
fi
if [ ! -s "$build/tests/run.txt" ]; then
  echo "no test named '$only'" >&2
  exit 1
fi

# a post=SCRIPT word names a Python check that reads the test's output folder,
# and state=random starts every flop of the design from a random value
run_one() {
  local name=$1 list=$2 top=$3
  shift 3
  local log="$BUILD/tests/$name.log"
  local out="$BUILD/tests/$name.out"
  local rtl="-f rtl/bmcr.f"
  local post=""
  local args=()
  for word in "$@"; do
    case "$word" in
      post=*) post=${word#post=} ;;
      state=random) args+=("--two-state=random:$SEED" "--two-state-module" "bmcr_top") ;;
      *) args+=("$word") ;;
    esac
  done
  case "$list" in dv/unit/*) rtl="" ;; esac
  rm -rf "$out"
  mkdir -p "$out"
  # one simulation thread a test, because the tests already run one a core and more threads
  # only share the same cores
  timeout "${TEST_TIMEOUT:-1800}" poppy sim --threads 1 --timescale 1ns/1ps $rtl -f "$list" --top "$top" \
    --seed "$SEED" +SEED="$SEED" +TEST="$name" +OUTDIR="$out" "${args[@]}" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && [ -n "$post" ]; then
    python3 "$post" "$out" "$name" >> "$log" 2>&1
    rc=$?
  fi
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "pass $name"
  else
    echo "FAIL $name (exit $rc, log $log)"
  fi
}
export -f run_one
export BUILD=$build SEED=$seed

tr '\n' '\0' < "$build/tests/run.txt" |
  xargs -0 -P "$jobs" -I{} bash -c 'run_one $1' _ {} | sort -k2 > "$build/tests/results.txt"
cat "$build/tests/results.txt"

# failures listed as known issues do not fail the run
known=dv/tests/known_failures.txt
passed=$(grep -c '^pass ' "$build/tests/results.txt")
failed=0
known_failed=0
while read -r word name _; do
  [ "$word" = FAIL ] || continue
  if [ -f "$known" ] && grep -q "^$name " "$known"; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < "$build/tests/results.txt"
if [ "$known_failed" -gt 0 ]; then
  echo "$known_failed failing tests are listed as known issues in $known"
fi
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
