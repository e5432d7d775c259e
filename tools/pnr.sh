#!/usr/bin/env bash
set -euo pipefail

top=$1
netlist=$2
config=$3
out=$4
cores=${PNR_CORES:-4}
time_limit=${PNR_TIME_LIMIT:-7200}

fail() {
  echo "$top: $*" >&2
  exit 1
}

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || fail "no OpenROAD flow scripts in FLOW_HOME"
router=$(command -v laypnr) || fail "laypnr is not on PATH"
[[ -s $netlist ]] || fail "no netlist $netlist"
[[ -s $config ]] || fail "no flow configuration $config"

mkdir -p "$out"
out=$(realpath "$out")
netlist=$(realpath "$netlist")
config=$(realpath "$config")
rm -rf "$out"/{results,logs,reports,objects} "$out"/{flow.log,wiring_check.log,summary.txt}

# The flow's steps write files that its make does not know as targets, so it
# runs one job at a time, even under make -j.
flow=(make -j1 -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$out"
  FLOW_VARIANT=base DESIGN_NAME="$top" PNR_NETLIST="$netlist"
  NUM_CORES="$cores" OPENROAD_EXE="$router")

# The netlist and constraints are put where the flow's synthesis would leave
# them, and make is told not to remake them, so it never calls Yosys.
sdc=$(cd "$out" && "${flow[@]}" --no-print-directory \
  --eval 'show-sdc: ; @echo $(SDC_FILE)' show-sdc)
[[ -s $sdc ]] || fail "the flow names no constraints file ($sdc)"
results=$out/results/ihp-sg13g2/$top/base
mkdir -p "$results"
cp -p "$netlist" "$results/1_2_yosys.v"
cp -p "$sdc" "$results/1_2_yosys.sdc"

status=0
start=$(date +%s)
(cd "$out" && timeout "$time_limit" "${flow[@]}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish) >"$out/flow.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))

if [[ $status -eq 124 ]]; then
  tail -n 20 "$out/flow.log"
  fail "stopped after $time_limit s"
elif [[ $status -ne 0 ]]; then
  tail -n 40 "$out/flow.log"
  fail "the flow ended with status $status, see $out/flow.log"
fi

# The sign-off hook finds only nets without any wire. Opens within a net's
# wire are found by the router's check of the metal.
reports=$out/reports/ihp-sg13g2/$top/base
[[ -s $results/6_final.odb ]] || fail "no routed design $results/6_final.odb"
rm -f "$reports/wiring_check.txt"
PNR_FINAL_DB=$results/6_final.odb PNR_WIRING_REPORT=$reports/wiring_check.txt \
  timeout 1800 "$router" -no_init -no_splash -exit "$(dirname "$(realpath "$0")")/pnr_wiring.tcl" \
  >"$out/wiring_check.log" 2>&1 || { tail -n 20 "$out/wiring_check.log"; fail "the wiring check did not finish"; }

"$(dirname "$0")/pnr_check.sh" "$top" "$out" "$seconds"
