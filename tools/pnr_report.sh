#!/usr/bin/env bash
# usage: tools/pnr_report.sh OUT FIGURES_TCL SYNTH_CELLS
set -u

out=$1
figures_tcl=$(realpath "$2")
synth_cells=$3

cell_limit=40000
report=$out/report.txt
failures=0
missed=0

fail() {
  echo "pnr: $*" >&2
  failures=$((failures + 1))
}

is_number() {
  [[ $1 =~ ^-?[0-9]+(\.[0-9]+)?$ ]]
}

judge() {
  if [ "$1" = 1 ]; then
    word=met
  else
    word=MISSED
    missed=$((missed + 1))
  fi
}

section() {
  printf '\n%s\n%s\n' "$1" "$(printf '%s' "$1" | tr '[:print:]' '-')" >> "$report"
}

if [ ! -s "$out/flow_command.txt" ]; then
  echo "pnr: no flow command in $out, run make pnr first" >&2
  exit 1
fi
read -r -a flow < <(sed 's/\\//g' "$out/flow_command.txt")
rm -f "$report"

# figures from the routed database, timed with the extracted parasitics
(cd "$out" && timeout 900 "${flow[@]}" run RUN_SCRIPT="$figures_tcl" RUN_LOG_NAME_STEM=bmcr_figures \
  > "$out/figures.log" 2>&1)
status=$?
reports=$(find "$out/reports" -name 6_finish.rpt -printf '%h\n' 2> /dev/null | head -1)
logs=$(find "$out/logs" -name 5_2_route.log -printf '%h\n' 2> /dev/null | head -1)
figures=${reports:-$out/reports}/bmcr_figures.txt
if [ $status -ne 0 ] || [ ! -s "$figures" ]; then
  tail -20 "$out/figures.log" >&2
  fail "figures step ended with $status, log in $out/figures.log"
fi

echo "Layout of $(sed -n 's/.*DESIGN_CONFIG=\([^ ]*\).*/\1/p' "$out/flow_command.txt") for ASAP7" > "$report"
echo "flow log: $out/flow.log" >> "$report"

section "Size"
synth_standard=$(awk '$1 == "standard_cells" { print $2 }' "$synth_cells" 2> /dev/null)
if is_number "${synth_standard:-x}"; then
  whole=$([ "$synth_standard" -lt $cell_limit ] && echo 1 || echo 0)
  judge "$whole"
  echo "standard cells outside the macros after synthesis: $synth_standard" \
    "(whole-block layout under $cell_limit: $word)" >> "$report"
  if [ "$whole" = 0 ]; then
    echo "the block is past the whole-block limit, so this layout is a trial and not a release layout" >> "$report"
  fi
else
  fail "synthesis cell count missing from $synth_cells"
  echo "NOT READ" >> "$report"
fi

section "Cells"
read_cells=0
{
  echo "    cells        um2  class"
  for class in logic tie macro physical; do
    line=$(awk -v class="$class" '$1 == "cells" && $2 == class { print $3, $4 }' "$figures" 2> /dev/null)
    read -r count area <<< "$line"
    if is_number "${count:-x}" && is_number "${area:-x}"; then
      printf '  %7d  %9.1f  %s\n' "$count" "$area" "$class"
      read_cells=$((read_cells + 1))
    fi
  done
  core=$(awk '$1 == "core_area" { print $2 }' "$figures" 2> /dev/null)
  if is_number "${core:-x}"; then
    echo "core area: $core um2"
    read_cells=$((read_cells + 1))
  fi
  echo "logic counts every cell placed for function, buffers and the clock tree included;"
  echo "physical counts fill, decap, tap and end cells"
} >> "$report"
if [ $read_cells -ne 5 ]; then
  fail "cell figures missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Routing"
unrouted=$(awk '$1 == "nets" && $3 == "unrouted" { print $4 }' "$figures" 2> /dev/null)
nets=$(awk '$1 == "nets" && $3 == "unrouted" { print $2 }' "$figures" 2> /dev/null)
drc_report=${reports:-$out/reports}/5_route_drc.rpt
drc_log=$(grep 'DRT-0199' "${logs:-$out/logs}/5_2_route.log" 2> /dev/null | tail -1 \
  | sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p')
if is_number "${unrouted:-x}" && is_number "${nets:-x}" && [ -f "$drc_report" ] \
  && is_number "${drc_log:-x}"; then
  drc=$(grep -c 'violation type' "$drc_report")
  judge "$([ "$unrouted" -eq 0 ] && echo 1)"
  echo "signal nets: $nets, unrouted: $unrouted (none: $word)" >> "$report"
  awk '$1 == "unrouted_net" { print "  " $2 }' "$figures" >> "$report"
  judge "$([ "$drc" -eq 0 ] && [ "$drc_log" -eq 0 ] && echo 1)"
  echo "router DRC violations: $drc in the report, $drc_log in the router's last count (none: $word)" \
    >> "$report"
else
  fail "routing figures missing or not readable"
  echo "NOT READ" >> "$report"
fi

section "Worst slack by corner and clock"
slack_lines=$(grep -c '^slack ' "$figures" 2> /dev/null)
if [ "${slack_lines:-0}" -ge 8 ] && ! grep -q '^slack .* none$' "$figures"; then
  echo "check  corner  clock      slack ps  verdict  start -> end" >> "$report"
  while read -r _ check corner clock slack path; do
    if ! is_number "$slack"; then
      fail "slack not readable for $check $corner $clock"
      continue
    fi
    judge "$(awk -v slack="$slack" 'BEGIN { print (slack >= 0) ? 1 : 0 }')"
    printf '%-6s %-7s %-9s %9s  %-7s  %s\n' "$check" "$corner" "$clock" "$slack" "$word" "$path" \
      >> "$report"
  done < <(grep '^slack ' "$figures")
else
  fail "slack figures missing, or a clock without paths at some corner"
  grep '^slack ' "$figures" >> "$report" 2> /dev/null
  echo "NOT READ" >> "$report"
fi

section "Clock crossings"
crossing_lines=$(grep -c '^crossing ' "$figures" 2> /dev/null)
if [ "${crossing_lines:-0}" -ge 6 ] && ! grep -q '^crossing .* none$' "$figures"; then
  echo "worst path of each kind under its maximum delay (syn/bmcr.sdc)" >> "$report"
  echo "kind           corner  slack ps  verdict  start -> end" >> "$report"
  while read -r _ kind corner slack path; do
    if ! is_number "$slack"; then
      fail "crossing slack not readable for $kind $corner"
      continue
    fi
    judge "$(awk -v slack="$slack" 'BEGIN { print (slack >= 0) ? 1 : 0 }')"
    printf '%-14s %-7s %9s  %-7s  %s\n' "$kind" "$corner" "$slack" "$word" "$path" >> "$report"
  done < <(grep '^crossing ' "$figures")
else
  fail "crossing figures missing, or a kind without paths at some corner"
  grep '^crossing ' "$figures" >> "$report" 2> /dev/null
  echo "NOT READ" >> "$report"
fi

echo "layout report: $report"
sed -n '/^Size/,$p' "$report" | grep -E 'MISSED|met\)|^(setup|hold|core_to_bit|bit_to_core|write_pointer) ' \
  | sed 's/^/  /'
if [ $failures -ne 0 ]; then
  echo "pnr: $failures report sections missing or not read" >&2
  exit 1
fi
if [ $missed -ne 0 ]; then
  echo "pnr: $missed figures missed" >&2
  exit 1
fi
