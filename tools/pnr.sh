#!/usr/bin/env bash
# usage: tools/pnr.sh OUT CONFIG FIGURES_TCL NETLIST CORES
set -u

main() {
  local out=$1
  local config=$2
  local figures_tcl=$3
  local netlist=$4
  local cores=$5

  if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
    echo "pnr: FLOW_HOME must name the OpenROAD flow folder" >&2
    return 1
  fi
  local laypnr
  laypnr=$(command -v laypnr) || {
    echo "pnr: laypnr is not on PATH" >&2
    return 1
  }
  if [ ! -s "$netlist" ]; then
    echo "pnr: no netlist at $netlist, run make synth first" >&2
    return 1
  fi

  config=$(realpath "$config")
  figures_tcl=$(realpath "$figures_tcl")
  netlist=$(realpath "$netlist")
  rm -rf "$out"
  mkdir -p "$out"
  out=$(realpath "$out")
  export TMPDIR=/tmp

  local flow=(make -f "$FLOW_HOME/Makefile" FLOW_HOME="$FLOW_HOME" DESIGN_CONFIG="$config"
    WORK_HOME="$out" OPENROAD_EXE="$laypnr" NUM_CORES="$cores" BMCR_NETLIST="$netlist")
  local results
  results=$(cd "$out" && "${flow[@]}" print-RESULTS_DIR | sed -n "s/^RESULTS_DIR: //p")
  local sdc
  sdc=$(cd "$out" && "${flow[@]}" print-SDC_FILE | sed -n "s/^SDC_FILE: //p")
  if [ -z "$results" ] || [ ! -f "$sdc" ]; then
    echo "pnr: the flow did not give its results folder and constraints" >&2
    return 1
  fi

  # the netlist stands in for the flow's own synthesis, which -o keeps from running
  mkdir -p "$results"
  cp "$netlist" "$results/1_2_yosys.v"
  cp "$sdc" "$results/1_2_yosys.sdc"
  flow+=(-o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc")
  printf '%q ' "${flow[@]}" > "$out/flow_command.txt"
  echo >> "$out/flow_command.txt"

  local start
  start=$(date +%s)
  (cd "$out" && timeout "${PNR_TIMEOUT:-2700}" "${flow[@]}" > "$out/flow.log" 2>&1)
  local status=$?
  echo "pnr: flow ended with $status after $(($(date +%s) - start)) s, log in $out/flow.log"

  tools/pnr_report.sh "$out" "$figures_tcl" "$(dirname "$netlist")/cells.txt"
  local report_status=$?
  if [ $status -ne 0 ]; then
    tail -20 "$out/flow.log" >&2
    return 1
  fi
  return $report_status
}

main "$@"
exit $?
