#!/usr/bin/env bash
# usage: tools/gate_sim.sh OUT NETLIST_NAME NETLIST SEED TEST
# tests: bringup (the top-level test on the netlist) and reset_x (start from unknown values)
set -u

out=$1
name=$2
netlist=$3
seed=$4
test=$5

if [ -z "${FLOW_HOME:-}" ] || [ ! -d "$FLOW_HOME/platforms/asap7/verilog/stdcell" ]; then
  echo "gate_sim: FLOW_HOME must name the flow folder that holds platforms/asap7" >&2
  exit 1
fi
command -v poppy > /dev/null || {
  echo "gate_sim: poppy is not on PATH" >&2
  exit 1
}
if [ ! -s "$netlist" ]; then
  echo "gate_sim: no netlist at $netlist" >&2
  exit 1
fi

folder=$out/$test-$name
rm -rf "$folder"
mkdir -p "$folder/cells"
report=$folder/report.txt

# the platform's cell models, copied for this run only
cp "$FLOW_HOME"/platforms/asap7/verilog/stdcell/*RVT*.v \
  "$FLOW_HOME"/platforms/asap7/verilog/stdcell/empty.v "$folder/cells/"
cp "$netlist" "$folder/netlist.v"
cells=("$folder"/cells/*.v)

echo "Gate-level simulation of the $name netlist $netlist, seed $seed, four states, no timing" > "$report"

case $test in
  bringup)
    words=(-f dv/gate/bmcr_gate_tb.f --top bmcr_tb +define+BMCR_NETLIST +TEST=bringup
      +OUTDIR="$folder/bringup.out")
    mkdir -p "$folder/bringup.out"
    ;;
  reset_x)
    words=(-f dv/gate/bmcr_reset_x_tb.f --top bmcr_reset_x_tb +define+BMCR_RAM_UNKNOWN)
    ;;
  *)
    echo "gate_sim: no test named $test" >&2
    exit 1
    ;;
esac

log=$folder/$test.log
start=$(date +%s)
timeout "${GATE_TIMEOUT:-5400}" poppy sim --timescale 1ns/1ps -nospecify "${words[@]}" \
  "${cells[@]}" "$folder/netlist.v" --seed "$seed" +SEED="$seed" > "$log" 2>&1
status=$?
seconds=$(($(date +%s) - start))
if [ $status -eq 0 ] && grep -q "^PASS $test\$" "$log"; then
  verdict=pass
else
  verdict=FAIL
fi
{
  echo
  echo "$test: $verdict (exit $status) in $seconds s, log $log"
  grep -E 'checks, [0-9]+ failures|^reset_x: ' "$log" | sed 's/^/  /'
  grep -m10 -E '^(ERROR|FATAL|Error|Fatal)' "$log" | sed 's/^/  /'
} >> "$report"
echo "gate_sim: $name $test $verdict (exit $status) in $seconds s"

echo "gate-level report: $report"
if [ $verdict != pass ]; then
  echo "gate_sim: $test failed on the $name netlist" >&2
  exit 1
fi
