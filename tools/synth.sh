#!/usr/bin/env bash
# usage: tools/synth.sh OUT TOP SDC THREADS DEFINES MACRO_MODELS SOURCES..
set -u

out=$1
top=$2
sdc=$3
threads=$4
defines=${5//,/ }
macro_models=${6//,/ }
shift 6
sources=("$@")

cell_limit=40000
multipliers_wanted=2
report=$out/report.txt
failures=0

fail() {
  echo "synth: $*" >&2
  failures=$((failures + 1))
}

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

section() {
  printf '\n%s\n%s\n' "$1" "$(printf '%s' "$1" | tr '[:print:]' '-')" >> "$report"
}

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7" ]; then
  echo "synth: FLOW_HOME must name the flow folder that holds platforms/asap7" >&2
  exit 1
fi

rm -rf "$out"
mkdir -p "$out"
export TMPDIR=/tmp

# netlist and timing
start=$(date +%s)
timeout 1200 gatesyn --run-record "$out/gatesyn.run.json" tools/synth.tcl \
  "$out" "$top" "$sdc" "$threads" "$defines" "${sources[@]}" > "$out/gatesyn.log" 2>&1
status=$?
synth_seconds=$(($(date +%s) - start))
if [ $status -ne 0 ]; then
  grep -E '^ERROR' "$out/gatesyn.log" | head -20 >&2
  echo "synth: gatesyn ended with $status, log in $out/gatesyn.log" >&2
  exit 1
fi

# multipliers, counted after a coarse synthesis that keeps each product whole
yosys_words=(--top "$top")
for define in $defines; do
  yosys_words+=(-D "$define")
done
for source in "${sources[@]}"; do
  case $source in
    *.f) yosys_words+=(-f "$source") ;;
    *) yosys_words+=("$source") ;;
  esac
done
read -r -a models <<< "$macro_models"
yosys_words+=("${models[@]}")
timeout 600 yosys -q -l "$out/yosys.log" -p "
  read_slang ${yosys_words[*]}
  synth -top $top -flatten -noalumacc -run :fine
  tee -q -o $out/yosys_stat.txt stat
  tee -q -o $out/yosys_mul.txt dump t:\$mul
" > /dev/null 2>&1
status=$?
if [ $status -ne 0 ]; then
  tail -20 "$out/yosys.log" >&2
  fail "yosys ended with $status, log in $out/yosys.log"
fi

{
  echo "Synthesis of $top for ASAP7 at the slow corner (SS, RVT), constraints $sdc"
  echo "gatesyn run: ${synth_seconds} s on $threads threads"
} > "$report"

section "Cells"
standard=$(awk '$1 == "standard_cells" { print $2 }' "$out/cells.txt" 2> /dev/null)
macros=$(awk '$1 == "macros" { print $2 }' "$out/cells.txt" 2> /dev/null)
registers=$(awk '$1 == "registers" { print $2 }' "$out/results.txt" 2> /dev/null)
area=$(awk '$1 == "area" { print $2 }' "$out/results.txt" 2> /dev/null)
if is_number "${standard:-x}" && is_number "${macros:-x}" && is_number "${registers:-x}" \
  && is_number "${area:-x}"; then
  if [ "$standard" -lt $cell_limit ]; then cells_verdict=met; else cells_verdict=MISSED; fi
  {
    echo "standard cells outside the macros: $standard (target under $cell_limit: $cells_verdict)"
    echo "registers: $registers"
    echo "area: $area um2, macros included"
    echo "macros: $macros"
    awk '$1 == "macro" { printf "  %-18s %s\n", $3, $2 }' "$out/cells.txt"
    echo "standard cells by unit, then the parts of units that hold 500 cells or more:"
    echo "    cells  registers  unit"
    awk '$1 == "unit" && $2 !~ /\// { print $3, $4, $2 }' "$out/cells.txt" | sort -rn \
      | awk '{ printf "  %7d  %9d  %s\n", $1, $2, $3 }'
    awk '$1 == "unit" && $2 ~ /\// && $3 >= 500 { print $3, $4, $2 }' "$out/cells.txt" | sort -rn \
      | awk '{ printf "  %7d  %9d  %s\n", $1, $2, $3 }'
  } >> "$report"
else
  fail "cell counts missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Multipliers"
multipliers=$(awk '$2 == "$mul" { print $1 }' "$out/yosys_stat.txt" 2> /dev/null)
if grep -q 'cells$' "$out/yosys_stat.txt" 2> /dev/null && [ -z "$multipliers" ]; then
  multipliers=0
fi
if is_number "${multipliers:-x}" && [ -f "$out/yosys_mul.txt" ] \
  && [ "$(grep -c '^ *cell \$mul ' "$out/yosys_mul.txt")" -eq "$multipliers" ]; then
  if [ "$multipliers" -eq $multipliers_wanted ]; then mul_verdict=met; else mul_verdict=MISSED; fi
  {
    echo "\$mul cells after read_slang and a coarse synthesis: $multipliers (target exactly $multipliers_wanted: $mul_verdict)"
    awk '
      $1 == "attribute" && $2 == "\\src" { source = $3; gsub(/"/, "", source) }
      $1 == "cell" { source_of_cell = source; source = "" }
      $1 == "parameter" { value[$2] = $3 }
      $1 == "connect" {
        signal = $0
        sub(/^ *connect [^ ]+ /, "", signal)
        gsub(/\\/, "", signal)
        value[$2] = signal
      }
      $1 == "end" && source_of_cell != "" {
        printf "  %s x %s bits, %s, %s x %s, at %s\n", value["\\A_WIDTH"], value["\\B_WIDTH"],
          value["\\A_SIGNED"] ? "signed" : "unsigned", value["\\A"], value["\\B"], source_of_cell
        source_of_cell = ""
      }' "$out/yosys_mul.txt"
  } >> "$report"
else
  fail "multiplier count missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Constraints"
if grep -q '^Warning: \[SDC-' "$out/gatesyn.log"; then
  fail "constraints did not apply cleanly"
  grep '^Warning: \[SDC-' "$out/gatesyn.log" | sed 's/^/  /' >> "$report"
else
  echo "every constraint applied" >> "$report"
fi

section "Setup slack by clock"
if [ -s "$out/clocks.txt" ]; then
  while read -r clock period registers; do
    if ! [ "${registers:-0}" -gt 0 ] 2> /dev/null; then
      fail "clock $clock reaches no register"
      echo "$clock: reaches no register" >> "$report"
      continue
    fi
    line=$(grep -m1 '^Endpoint ' "$out/slack_$clock.txt" 2> /dev/null)
    slack=$(printf '%s' "$line" | sed -n 's/^Endpoint .*, slack \(-\{0,1\}[0-9.]*\), from .*$/\1/p')
    if is_number "${slack:-x}"; then
      printf '%-9s period %8s ps, %6s registers, worst slack %10s ps, %s\n' "$clock" "$period" \
        "$registers" "$slack" \
        "$(printf '%s' "$line" | sed 's/^Endpoint \(.*\), slack .*, from \(.*\)$/\2 -> \1/')" >> "$report"
    else
      fail "no setup slack for clock $clock"
      echo "$clock: NOT READ" >> "$report"
    fi
  done < "$out/clocks.txt"
else
  fail "no clocks listed"
  echo "NOT READ" >> "$report"
fi
estimate=$(grep -m1 '^Note: \[FLOW-040\] ' "$out/gatesyn.log" | sed 's/^Note: \[FLOW-040\] //')
if [ -n "$estimate" ]; then
  {
    echo "These slacks time the netlist as written, with ideal clocks and wires by fan-out."
    echo "The synthesis estimate of the layout (wires, clock tree, port buffers, repair, 5% derate) gives:"
    echo "  $estimate"
    grep -m1 '^Note: \[FLOW-041\] ' "$out/gatesyn.log" \
      | sed -n 's/^.*\(a build for speed would have some [0-9]* ps to spare\).*$/  By a guess without loads, \1./p'
  } >> "$report"
else
  fail "no layout estimate in the log"
  echo "estimate: NOT READ" >> "$report"
fi

section "Word clock capture"
wclk_slack=$(sed -n 's/^ *\(-\{0,1\}[0-9.]*\) *slack .*$/\1/p' "$out/wclk_capture.txt" 2> /dev/null | head -1)
wclk_delay=$(sed -n 's/^ *\([0-9.]*\) .*input delay.*$/\1/p' "$out/wclk_capture.txt" 2> /dev/null | head -1)
if is_number "${wclk_slack:-x}" && is_number "${wclk_delay:-x}" \
  && grep -q '^Startpoint wclk_i, falling edge of bit_clk' "$out/wclk_capture.txt"; then
  {
    echo "wclk_i to the bit clock: timed, input delay $wclk_delay ps after the falling edge, slack $wclk_slack ps"
    grep -m1 '^Endpoint ' "$out/wclk_capture.txt" | sed 's/^/  /'
  } >> "$report"
else
  fail "word clock capture path not timed"
  echo "wclk_i to the bit clock: NOT TIMED" >> "$report"
fi
if grep -q '^no path is found' "$out/wclk_core.txt" 2> /dev/null; then
  echo "wclk_i to the core clock: cut, the core synchronizes it" >> "$report"
else
  fail "wclk_i reaches core clock registers without a cut"
  sed 's/^/  /' "$out/wclk_core.txt" >> "$report"
fi

section "Clock crossings"
echo "worst path of each kind under its maximum delay (syn/bmcr.sdc)" >> "$report"
for kind in core_to_bit bit_to_core write_pointer; do
  line=$(grep -m1 '^Endpoint ' "$out/crossing_$kind.txt" 2> /dev/null)
  slack=$(printf '%s' "$line" | sed -n 's/^Endpoint .*, slack \(-\{0,1\}[0-9.]*\), from .*$/\1/p')
  if is_number "${slack:-x}"; then
    verdict=$(awk -v slack="$slack" 'BEGIN { print (slack >= 0) ? "met" : "MISSED" }')
    printf '%-13s slack %10s ps (%s), %s\n' "$kind" "$slack" "$verdict" \
      "$(printf '%s' "$line" | sed 's/^Endpoint \(.*\), slack .*, from \(.*\)$/\2 -> \1/')" >> "$report"
  else
    fail "no crossing path of kind $kind"
    echo "$kind: NOT READ" >> "$report"
  fi
done

section "Reset recovery"
if grep -q '^no path is found' "$out/recovery.txt" 2> /dev/null; then
  echo "not timed before placement: the constraints cut every asynchronous set and reset pin" >> "$report"
elif grep -q '^Endpoint .*, slack ' "$out/recovery.txt" 2> /dev/null; then
  sed 's/^/  /' "$out/recovery.txt" >> "$report"
else
  fail "reset recovery report missing"
  echo "NOT READ" >> "$report"
fi

section "Ten worst paths"
worst_count=$(grep -c '^Endpoint .*, slack .*, from ' "$out/worst_ends.txt" 2> /dev/null)
if [ "${worst_count:-0}" -ge 1 ] \
  && [ "$(grep -c '^Startpoint ' "$out/worst_paths.txt" 2> /dev/null)" -eq "$worst_count" ]; then
  echo "slack in ps, start point -> end point" >> "$report"
  sed -n 's/^Endpoint \(.*\), slack \(.*\), from \(.*\)$/\2 \3 \1/p' "$out/worst_ends.txt" \
    | awk '{ printf "%10s  %s -> %s\n", $1, $2, $3 }' >> "$report"
else
  fail "worst paths missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Worst path of each register pair"
if grep -q '^Endpoint ' "$out/ends.txt" 2> /dev/null; then
  echo "from the 2,000 worst end points, slack in ps" >> "$report"
  sed -n 's/^Endpoint \(.*\), slack \(.*\), from \(.*\)$/\2 \3 \1/p' "$out/ends.txt" \
    | awk '
      function register(pin) {
        sub(/\/[A-Za-z0-9_]+$/, "", pin)
        sub(/\$_[A-Za-z0-9_]+_$/, "", pin)
        sub(/(\[[0-9]+\])+$/, "", pin)
        return pin
      }
      {
        key = register($2) " -> " register($3)
        if (!(key in seen)) {
          seen[key] = 1
          order[++count] = key
          slack[key] = $1
        }
      }
      END {
        for (i = 1; i <= count && i <= 10; i++) printf "%10s  %s\n", slack[order[i]], order[i]
      }' >> "$report"
else
  fail "end point list missing"
  echo "NOT READ" >> "$report"
fi

section "Register bits without a flip-flop"
if grep -q '	kept	' "$out/removed_registers.txt" 2> /dev/null; then
  awk -F '\t' '!/^#/ && $2 != "kept" { count[$2]++ }
    END { for (class in count) printf "  %-6s %6d\n", class, count[class] }' "$out/removed_registers.txt" \
    | sort >> "$report"
  echo "largest registers among them:" >> "$report"
  awk -F '\t' '!/^#/ && $2 != "kept" {
      name = $1
      sub(/\[[0-9]+\]$/, "", name)
      key = name " (" $2 ", " $3 ")"
      count[key]++
    }
    END { for (key in count) print count[key], key }' "$out/removed_registers.txt" \
    | sort -k1,1rn -k2 | head -10 | awk '{ count = $1; $1 = ""; printf "  %6d%s\n", count, $0 }' >> "$report"
else
  fail "register record missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Untimed ports"
if [ -f "$out/untimed_ports.txt" ]; then
  echo "clocks, resets, inputs that nothing reads and constant outputs:" >> "$report"
  awk '
    function flush() {
      if (bus != "") print "  " bus "[" (last == first ? first : last ":" first) "]"
      bus = ""
    }
    match($0, /\[[0-9]+\]$/) {
      name = substr($0, 1, RSTART - 1)
      bit = substr($0, RSTART + 1, RLENGTH - 2) + 0
      if (name == bus && bit == last + 1) {
        last = bit
        next
      }
      flush()
      bus = name
      first = bit
      last = bit
      next
    }
    {
      flush()
      print "  " $0
    }
    END { flush() }' "$out/untimed_ports.txt" >> "$report"
else
  fail "untimed port list missing"
  echo "NOT READ" >> "$report"
fi

section "Path details"
cat "$out/worst_paths.txt" >> "$report"

echo "synthesis report: $report"
echo "  standard cells ${standard:-?} (under $cell_limit: ${cells_verdict:-not read}), macros ${macros:-?}"
echo "  multipliers ${multipliers:-?} (exactly $multipliers_wanted: ${mul_verdict:-not read})"
grep ' period .* worst slack ' "$report" | sed 's/^/  /'
echo "  estimate: ${estimate:-not read}"
echo "  word clock capture slack ${wclk_slack:-not read} ps"
if [ $failures -ne 0 ]; then
  echo "synth: $failures report sections missing or not read" >&2
  exit 1
fi
