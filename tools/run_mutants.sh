#!/usr/bin/env bash
# Applies rows of the mutant table to copies of the tree and runs each row's test in the simulator.
# usage: tools/run_mutants.sh [--build-only|--prove] BUILD_DIR [ci|all|ID...]
# A row is killed when its test fails, the testbench watchdog included. A build error, a
# wall-clock time-out, a simulator crash or a test that fails without the mutant is no kill.
# A row that the table marks as equivalent also has its proof run (an equivalence check of its
# module against the same module without the mutant), and it counts as proved only when the
# proof passes. The exit status is non-zero when a row marked as in CI is neither killed, proved
# nor waived (or, with --build-only, does not build), or when a row marked as equivalent is
# killed. --prove runs only the proofs, of every selected row, and exits non-zero unless every
# one passes. A row whose note holds valid= or after= rules is proved from reset on a miter
# (dv/mutants/miter.py), one whose note names blacklist= nets by Yosys's equivalence passes with
# every other net matched by name, and any other by eqy, with the nets that the note names as
# unmatched= left to the partitions that read them.
set -u
build_only=0
prove=0
case "${1:-}" in
  --build-only) build_only=1; shift ;;
  --prove) prove=1; shift ;;
esac
if [ $# -lt 1 ]; then
  echo "usage: tools/run_mutants.sh [--build-only|--prove] BUILD_DIR [ci|all|ID...]" >&2
  exit 2
fi
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
select=("${@:-ci}")
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
jobs=${JOBS:-$(nproc)}
export SEED=${SEED:-1}
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}
export MUTANT_PROOF_TIMEOUT=${MUTANT_PROOF_TIMEOUT:-7200}
export PROOF_JOBS=${PROOF_JOBS:-2}
root=$(pwd)

for tool in poppy python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_mutants: $tool not found" >&2
    exit 1
  fi
done
if [ ! -f "$table" ]; then
  echo "run_mutants: no table $table" >&2
  exit 1
fi

# rows to run: id, file, line, old, new, test, ci, table status, note
python3 - "$table" "${select[@]}" > "$build/rows.tsv" <<'EOF' || exit 1
import sys
table, select = sys.argv[1], sys.argv[2:]
columns = None
rows = []
for number, line in enumerate(open(table), 1):
    line = line.rstrip("\n")
    if not line or line.startswith("#"):
        continue
    fields = line.split("\t")
    if columns is None:
        columns = fields
        continue
    if len(fields) != len(columns):
        sys.exit(f"run_mutants: {table}:{number}: {len(fields)} fields, {len(columns)} expected")
    rows.append(dict(zip(columns, fields)))
ids = {row["id"] for row in rows}
for name in select:
    if name not in ("ci", "all") and name not in ids:
        sys.exit(f"run_mutants: no row {name}")
waived = [row["id"] for row in rows if row["status"] == "waived"]
if len(waived) > 2:
    sys.exit(f"run_mutants: {len(waived)} rows waived ({' '.join(waived)}), two at most")
for row in rows:
    if row["status"] in ("equivalent", "waived") and row.get("note", "-") in ("", "-"):
        sys.exit(f"run_mutants: row {row['id']} is {row['status']} without a reason in its note")
    if "all" in select or row["id"] in select or ("ci" in select and row["ci"] == "yes"):
        print("\t".join(row.get(c, "-") for c in ("id", "file", "line", "old", "new", "test", "ci",
                                                   "status", "note")))
EOF
if [ ! -s "$build/rows.tsv" ]; then
  echo "run_mutants: no rows selected (${select[*]})" >&2
  exit 1
fi

# one snapshot of the tree, shared by hard links
rm -rf "$build/tree" "$build/rows" "$build/base"
mkdir -p "$build/tree" "$build/rows" "$build/base"
skip=(--exclude=./.git --exclude=./build)
case "$build" in "$root"/*) skip+=("--exclude=./${build#"$root"/}") ;; esac
tar -C "$root" "${skip[@]}" -cf - . | tar -C "$build/tree" -xf - || exit 1

# test lines: name, file list, top, plusargs
grep -hv '^\s*\(#\|$\)' "$root"/dv/tests/*.list > "$build/tests.txt"

# run_test TREE NAME OUT: prints one word (pass, fail, timeout, refused, crash, unknown) and a reason
run_test() {
  local tree=$1 name=$2 out=$3
  local line list top post="" args=() rtl="-f rtl/bmcr.f"
  line=$(awk -v t="$name" '$1 == t' "$build/tests.txt" | head -n 1)
  if [ -z "$line" ]; then
    echo "unknown no test named $name"
    return
  fi
  read -r _ list top rest <<< "$line"
  for word in $rest; do
    case "$word" in post=*) post=${word#post=} ;; *) args+=("$word") ;; esac
  done
  case "$list" in dv/unit/*) rtl="" ;; esac
  rm -rf "$out"
  mkdir -p "$out/out"
  local mode=(--seed "$SEED" +SEED="$SEED" +TEST="$name" +OUTDIR="$out/out" "${args[@]}")
  if [ "$BUILD_ONLY" = 1 ]; then
    mode=(--lint-only)
  fi
  local start=$SECONDS rc
  (cd "$tree" && timeout "$MUTANT_TIMEOUT" poppy sim --timescale 1ns/1ps $rtl -f "$list" --top "$top" \
    --status "$out/status" "${mode[@]}" > "$out/log" 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && [ -n "$post" ] && [ "$BUILD_ONLY" = 0 ]; then
    (cd "$tree" && python3 "$post" "$out/out" "$name" >> "$out/log" 2>&1)
    rc=$?
  fi
  local took=$((SECONDS - start))
  local first
  first=$(head -n 1 "$out/status" 2>/dev/null)
  if [ $rc -eq 124 ]; then
    echo "timeout ${took}s wall clock"
  elif [ "$first" = refused ]; then
    echo "refused $(grep -m 1 -i 'error' "$out/log" | cut -c1-200)"
  elif [ $rc -gt 128 ] || [ -z "$first" ]; then
    echo "crash exit $rc after ${took}s"
  elif [ "$BUILD_ONLY" = 1 ]; then
    [ $rc -eq 0 ] && echo "pass builds" || echo "refused exit $rc"
  elif [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$out/log"; then
    echo "pass ${took}s"
  else
    echo "fail ${took}s: $(grep -m 1 -E '^(ERROR|FATAL)' "$out/log" | cut -c1-200)"
  fi
}

# apply ID FILE LINE OLD NEW TREE: the line is found by its text, whitespace aside
apply_row() {
  python3 - "$@" <<'EOF'
import os, re, sys
ident, path, line, old, new, tree = sys.argv[1:]
target = os.path.join(tree, path)
if not os.path.exists(target):
    print(f"gone: {path} missing"); sys.exit(3)
lines = open(target).read().split("\n")
key = re.sub(r"\s+", "", old)
hits = [i for i, text in enumerate(lines) if re.sub(r"\s+", "", text) == key]
if not hits:
    print("gone: old text not found"); sys.exit(3)
if len(hits) > 1:
    print(f"gone: old text found {len(hits)} times"); sys.exit(3)
index = hits[0]
indent = re.match(r"\s*", lines[index]).group()
lines[index] = indent + new
# a new file, so the snapshot behind the hard link is left as it was
os.remove(target)
with open(target, "w") as handle:
    handle.write("\n".join(lines))
print(f"applied at line {index + 1}")
EOF
}

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 ci=$7 kept=$8
  # the ninth field, the note, is read by --prove only
  local dir="$build/rows/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -al "$build/tree" "$dir/tree"
  local applied
  applied=$(apply_row "$id" "$file" "$line" "$old" "$new" "$dir/tree")
  if [ $? -ne 0 ]; then
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" gone "$test" "$ci" "$kept" "$applied"
    rm -rf "$dir/tree"
    return
  fi
  local result word reason status
  result=$(run_test "$dir/tree" "$test" "$dir/run")
  word=${result%% *}
  reason=${result#* }
  local base=""
  [ -f "$build/base/$test.result" ] && base=$(cut -d' ' -f1 "$build/base/$test.result")
  # nothing counts against a row whose test fails, or does not build, without the mutant
  if [ "$base" != pass ]; then
    status=base-fails
    printf '%s\t%s\t%s\t%s\t%s\t%s (%s)\n' "$id" "$status" "$test" "$ci" "$kept" \
      "without the mutant: $(cut -d' ' -f2- "$build/base/$test.result" 2>/dev/null)" "$applied"
    rm -rf "$dir/tree"
    return
  fi
  case "$word" in
    refused) status=does-not-build ;;
    timeout) status=timeout ;;
    crash) status=crash ;;
    unknown) status=no-test ;;
    pass)
      if [ "$BUILD_ONLY" = 1 ]; then status=builds; else status=survived; fi ;;
    fail) status=killed ;;
    *) status=crash ;;
  esac
  printf '%s\t%s\t%s\t%s\t%s\t%s (%s)\n' "$id" "$status" "$test" "$ci" "$kept" "$reason" "$applied"
  rm -rf "$dir/tree"
}
export -f run_test apply_row run_row
export BUILD_ONLY=$build_only build

# prove_row ID FILE LINE OLD NEW TEST CI KEPT NOTE: the equivalence of the row's module, without
# the mutant as gold and with it as gate. Prints one line that starts with proved or not-proved.
prove_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 note=$9
  local dir="$build/prove/$id" applied module rules unmatched blacklist left rc reason tree side start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -al "$build/tree" "$dir/gate"
  if ! applied=$(apply_row "$id" "$file" "$line" "$old" "$new" "$dir/gate"); then
    echo "not-proved $applied"
    return
  fi
  module=$(basename "$file" .sv)

  # rules valid=DATA:VALID and after=DATA:PULSE in the note ask for a miter of the module with
  # and without the mutant, proved from reset by sby, instead of eqy, which knows no reset state
  rules=$(grep -oE '(valid|after)=[A-Za-z0-9_:,]+' <<< "$note" | tr '\n' ' ')
  if [ -n "$rules" ]; then
    # shellcheck disable=SC2086
    if ! python3 "$root/dv/mutants/miter.py" --gold "$build/tree" --gate "$dir/gate" \
      --file "$file" --out "$dir/miter" $rules > "$dir/miter.log" 2>&1; then
      echo "not-proved $module, no miter ($(tail -n 1 "$dir/miter.log" | cut -c1-160))"
      return
    fi
    (cd "$dir/miter" && timeout "$MUTANT_PROOF_TIMEOUT" sby -f miter.sby > sby.log 2>&1)
    rc=$?
    if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$dir/miter/sby.log"; then
      echo "proved $module from reset under ${rules% } in $((SECONDS - start)) s ($applied)"
    else
      reason=$(grep -m 1 -E "failed assertion|ERROR|DONE \((FAIL|UNKNOWN|TIMEOUT)" "$dir/miter/sby.log" |
        cut -c1-160)
      echo "not-proved $module from reset, exit $rc after $((SECONDS - start)) s ${reason}"
    fi
    return
  fi

  for side in gold gate; do
    tree="$build/tree"
    [ "$side" = gate ] && tree="$dir/gate"
    sed "s#^#$tree/#" "$build/tree/rtl/bmcr.f" > "$dir/$side.f"
  done

  # nets named in the note as blacklist=NAME,NAME differ by design of the mutant in states that
  # never reach a register or output, so Yosys matches every other net of the two copies by
  # name and proves each match from the matches at the registers and inputs that feed it
  blacklist=$(grep -o 'blacklist=[A-Za-z0-9_,]*' <<< "$note" | cut -d= -f2 | tr ',' '\n')
  if [ -n "$blacklist" ]; then
    # blacklist=none matches every net
    grep -vx none <<< "$blacklist" > "$dir/blacklist.txt"
    cat > "$dir/equiv.ys" <<EOT
read_slang -D SYNTHESIS --top $module -f $dir/gold.f
prep -top $module
memory_map
rename $module gold
design -stash gold
read_slang -D SYNTHESIS --top $module -f $dir/gate.f
prep -top $module
memory_map
rename $module gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist $dir/blacklist.txt gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
EOT
    (cd "$dir" && TMPDIR=/tmp timeout "$MUTANT_PROOF_TIMEOUT" yosys -q -l equiv.log equiv.ys > /dev/null 2>&1)
    rc=$?
    if [ $rc -eq 0 ] && grep -q "Equivalence successfully proven" "$dir/equiv.log"; then
      left=$(paste -sd ' ' "$dir/blacklist.txt")
      echo "proved $module by matching every net${left:+ but $left} in $((SECONDS - start)) s ($(grep -m 1 -o 'Found [0-9]* \$equiv cells' "$dir/equiv.log"), $applied)"
    else
      reason=$(grep -m 1 -E "Unproven|ERROR" "$dir/equiv.log" | sed 's/^ *//' | cut -c1-160)
      echo "not-proved $module by matching, exit $rc after $((SECONDS - start)) s ${reason}"
    fi
    return
  fi

  cat > "$dir/$id.eqy" <<EOT
[gold]
read_slang -D SYNTHESIS --top $module -f $dir/gold.f
prep -top $module
memory_map

[gate]
read_slang -D SYNTHESIS --top $module -f $dir/gate.f
prep -top $module
memory_map

EOT
  # nets named in the note as unmatched=NAME,NAME differ inside the module by design of the
  # mutant, so they are left to the partitions of their readers
  unmatched=$(grep -o 'unmatched=[A-Za-z0-9_*,]*' <<< "$note" | cut -d= -f2 | tr ',' ' ')
  if [ -n "$unmatched" ]; then
    echo "[match *]" >> "$dir/$id.eqy"
    for net in $unmatched; do
      printf 'gold-nomatch %s\ngate-nomatch %s\n' "$net" "$net" >> "$dir/$id.eqy"
    done
    echo >> "$dir/$id.eqy"
  fi
  printf '[strategy sat]\nuse sat\ndepth 5\n' >> "$dir/$id.eqy"
  (cd "$dir" && timeout "$MUTANT_PROOF_TIMEOUT" eqy -f -j "$PROOF_JOBS" "$id.eqy" > eqy.log 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && grep -q "DONE (PASS" "$dir/eqy.log"; then
    echo "proved $module by eqy in $((SECONDS - start)) s ($applied)"
  else
    reason=$(grep -m 1 -iE "failed to prove|error" "$dir/eqy.log" | cut -c1-160)
    echo "not-proved $module, eqy exit $rc after $((SECONDS - start)) s ${reason}"
  fi
}
export -f prove_row

# the proof tools, when a selected row asks for a proof
if [ "$prove" = 1 ] || { [ "$build_only" = 0 ] && cut -f8 "$build/rows.tsv" | grep -qx equivalent; }; then
  for tool in eqy sby yosys; do
    if ! command -v "$tool" > /dev/null; then
      echo "run_mutants: $tool not found" >&2
      exit 1
    fi
  done
fi
mkdir -p "$build/prove"

# --prove: every selected row's proof, one after the other
if [ "$prove" = 1 ]; then
  failed=0
  while IFS=$'\t' read -r id file line old new test ci kept note; do
    result=$(prove_row "$id" "$file" "$line" "$old" "$new" "$test" "$ci" "$kept" "$note")
    case "$result" in
      proved*) echo "$id equivalent: ${result#proved }" ;;
      *)
        echo "$id not proved: ${result#not-proved }"
        failed=$((failed + 1))
        ;;
    esac
  done < "$build/rows.tsv"
  [ "$failed" -eq 0 ]
  exit
fi

# the proofs of the rows marked as equivalent run beside the simulations, each as a job of its own
provers=()
if [ "$build_only" = 0 ]; then
  while IFS=$'\t' read -r id file line old new test ci kept note; do
    [ "$kept" = equivalent ] || continue
    prove_row "$id" "$file" "$line" "$old" "$new" "$test" "$ci" "$kept" "$note" \
      > "$build/prove/$id.result" &
    provers+=($!)
  done < "$build/rows.tsv"
fi

# each test once without a mutant, so that a failing test kills nothing
cut -f6 "$build/rows.tsv" | sort -u |
  xargs -P "$jobs" -I{} bash -c 'run_test "$build/tree" "$1" "$build/base/$1" > "$build/base/$1.result"' _ {}
for result in "$build"/base/*.result; do
  name=$(basename "$result" .result)
  echo "base $name: $(cat "$result")"
done

tr '\t' '\037' < "$build/rows.tsv" |
  xargs -d '\n' -P "$jobs" -I{} bash -c 'IFS=$'"'"'\037'"'"' read -r -a f <<< "$1"; run_row "${f[@]}"' _ {} |
  sort > "$build/results.tsv"

# a row marked as equivalent counts as proved once its proof passes and its test does not kill it
for pid in "${provers[@]}"; do
  wait "$pid"
done
while IFS=$'\t' read -r id status test ci kept reason; do
  verdict=$status
  if [ "$build_only" = 0 ] && [ "$kept" = equivalent ]; then
    proof=$(cat "$build/prove/$id.result" 2>/dev/null)
    [ -n "$proof" ] || proof="not-proved no result from the proof"
    case "$status:$proof" in
      survived:proved*) verdict=proved ;;
      killed:*) verdict=killed-but-equivalent ;;
    esac
    reason="$reason; proof: $proof"
  elif [ "$status" = survived ] && [ "$kept" = waived ]; then
    verdict=waived
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" "$ci" "$kept" "$reason"
done < "$build/results.tsv" > "$build/verdicts.tsv"

awk -F'\t' '{printf "%-4s %-15s %-22s ci=%-3s %s\n", $1, $2, $3, $4, $6}' "$build/verdicts.tsv"
rows=$(wc -l < "$build/rows.tsv")
done_rows=$(wc -l < "$build/verdicts.tsv")
summary=$(cut -f2 "$build/verdicts.tsv" | sort | uniq -c | awk '{printf "%s%s %s", sep, $1, $2; sep=", "}')
echo "mutants: $summary"
echo "mutants: $rows rows in $SECONDS s"
bad=$(awk -F'\t' -v b="$build_only" '
  $2 == "killed-but-equivalent" { print; next }
  $4 != "yes" { next }
  b == 1 && $2 != "builds" { print; next }
  b == 0 && $2 != "killed" && $2 != "proved" && $2 != "waived" { print }' "$build/verdicts.tsv" | wc -l)
if [ "$done_rows" -ne "$rows" ]; then
  echo "run_mutants: $done_rows results for $rows rows" >&2
  exit 1
fi
if [ "$bad" -gt 0 ]; then
  echo "run_mutants: $bad rows marked as in CI are neither killed, proved nor waived, or are killed while marked as equivalent" >&2
  exit 1
fi
exit 0
