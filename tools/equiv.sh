#!/usr/bin/env bash
set -euo pipefail

if [[ $# -lt 6 ]]; then
  echo "usage: $0 top synthesis_list netlist stages_folder output_folder clock.." >&2
  exit 5
fi
top=$1
list=$2
netlist=$3
stages=$4
out=$5
shift 5
clocks=("$@")
threads=${EQUIV_THREADS:-8}
budget=${EQUIV_BUDGET:-3600}
memory=${EQUIV_MEMORY_GB:-16}
reset=${EQUIV_RESET:-}
reset_cycles=${EQUIV_RESET_CYCLES:-4}
golden_netlist=${EQUIV_GOLDEN_NETLIST:-}

# a check that cannot be carried out ends as the checker's own "could not run"
fail() {
  echo "$netlist: $*" >&2
  exit 5
}

[[ -n ${PDK_ROOT:-} ]] || fail "PDK_ROOT is not set"
ref=$(readlink -f "$PDK_ROOT")/ihp-sg13g2/libs.ref
libraries=(
  "$ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
  "$ref/sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_slow_1p08V_125C.lib"
  "$ref/sg13g2_sram/lib/RM_IHPSG13_1P_64x64_c2_bm_bist_slow_1p08V_125C.lib"
)

# inputs
[[ -s $list ]] || fail "no file list $list"
[[ -s $netlist ]] || fail "no netlist"
[[ -s $stages/ladder.txt || -s $stages/ladder.txt.gz ]] || fail "no stages in $stages"
for library in "${libraries[@]}"; do
  [[ -s $library ]] || fail "no library $library"
done
if [[ -n $golden_netlist ]]; then
  [[ -s $golden_netlist ]] || fail "no golden netlist $golden_netlist"
fi

# The reference has to hold the same macros as the netlist, so a simulation
# list with its behavioral RAM wrappers is refused.
sources=()
while read -r line || [[ -n $line ]]; do
  line=${line%%//*}
  line=${line//[[:space:]]/}
  [[ -n $line ]] || continue
  if [[ $line == *.sv && -f ${line%.sv}_macro.sv ]]; then
    fail "$list names $line, which has a macro version: give the synthesis list"
  fi
  sources+=("$line")
done <"$list"
[[ ${#sources[@]} -gt 0 ]] || fail "no source in $list"

# The checker refuses inputs in its working folder and paths through links, so
# it runs in the real output folder with its inputs copied one folder below.
mkdir -p "$out"
work=$(cd "$out" && pwd -P)
rm -rf "$work/in" "$work"/eqcheck.work.*
rm -f "$work"/{job.yaml,ref.log,eqcheck.log,run.txt,report.json,summary.txt}
mkdir "$work/in"
cp -rL "$stages" "$work/in/stages"

# Cells of the library without an output (fill, decap, antenna diodes) carry
# no logic. They are taken out of the copy so that the checker has nothing of
# its own to drop, and an instance that it still drops fails the check.
physical=$(awk '
  /^ *cell *\(/ {
    if (name != "" && !driven) print name
    name = $0
    sub(/^ *cell *\( *"?/, "", name)
    sub(/"? *\).*/, "", name)
    driven = 0
  }
  /direction *: *"?(output|inout)/ { driven = 1 }
  END { if (name != "" && !driven) print name }
' "${libraries[0]}")
[[ -n $physical ]] || fail "no cell without an output in ${libraries[0]}"
awk -v cells="$physical" -v record="$work/in/removed.txt" '
  BEGIN {
    count = split(cells, names, "\n")
    for (i = 1; i <= count; i++) skip[names[i]] = 1
    printf "" > record
  }
  inside { if ($0 ~ /\);[[:space:]]*$/) inside = 0; next }
  $1 in skip {
    removed[$1]++
    if ($0 !~ /\);[[:space:]]*$/) inside = 1
    next
  }
  { print }
  END { for (cell in removed) printf "%s %d\n", cell, removed[cell] > record }
' "$netlist" >"$work/in/netlist.v"
removed=$(sort "$work/in/removed.txt" | paste -sd ',' - | sed 's/,/, /g')

# A netlist as the golden design, such as the synthesized one against the
# routed one, is compared gate by gate. The reference is still written for its
# boxes and ports.
golden=in/ref.v
if [[ -n $golden_netlist ]]; then
  cp "$golden_netlist" "$work/in/golden.v"
  golden=in/golden.v
fi

# reference, from the repository root like the file lists
lib_options=()
for library in "${libraries[@]}"; do
  lib_options+=(--lib "$library")
done
if ! gatesyn ref --top "$top" "${lib_options[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" "${sources[@]}" >"$work/ref.log" 2>&1; then
  tail -n 20 "$work/ref.log"
  fail "no reference written"
fi
[[ -s $work/in/ref.v && -f $work/in/ref.v.boxes ]] || fail "no reference written"
if grep -q '^stop ' "$work/in/findings.txt"; then
  fail "reference stopped: $(grep '^stop ' "$work/in/findings.txt")"
fi

# every clock must be an input of the reference
for clock in "${clocks[@]}"; do
  grep -Eq "^ *input +(\[[^]]*\] +)?$clock;" "$work/in/ref.v" || fail "clock $clock is no input of $top"
done

# The netlist has to agree whatever an x of the reference holds, unless
# EQUIV_GOLDEN_X is dont_care. The findings on x are listed in the summary
# either way.
golden_x=${EQUIV_GOLDEN_X:-free}
[[ $golden_x == free || $golden_x == dont_care ]] || fail "EQUIV_GOLDEN_X is $golden_x"
open_values=$(grep -E '^(x|z|undriven|full_case|parallel_case) ' "$work/in/findings.txt" || true)

# A reset, given as input=level, lets the checker start both designs from it.
# Without one every power-up state of the netlist is compared, which can leave
# a difference deep in the logic without an answer.
reset_key=
if [[ -n $reset ]]; then
  [[ $reset =~ ^[A-Za-z_][A-Za-z0-9_]*=[01]$ ]] || fail "EQUIV_RESET is $reset, not input=level"
  [[ $reset_cycles =~ ^[1-9][0-9]*$ ]] || fail "EQUIV_RESET_CYCLES is $reset_cycles"
  grep -Eq "^ *input +${reset%=*};" "$work/in/ref.v" || fail "reset ${reset%=*} is no input of $top"
  reset_key="{${reset%=*}: ${reset#*=}}"
fi

quote() {
  local item joined=
  for item in "$@"; do
    joined+="${joined:+, }'$item'"
  done
  echo "[$joined]"
}

{
  echo "input_paths:"
  echo "  - ['$golden', 'in/ref.v.boxes']"
  echo "  - ['in/netlist.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: $(quote "${libraries[@]}")"
  echo "mode: replace"
  if [[ -n $reset_key ]]; then
    echo "reset: $reset_key"
    echo "reset_cycles: $reset_cycles"
  fi
  echo "golden_x: $golden_x"
  if [[ -z $golden_netlist ]]; then
    echo "coarse_cells: true"
  fi
  echo "clock: $(quote "${clocks[@]}")"
  [[ ${#clocks[@]} -eq 1 ]] || echo "control_rule: off"
  [[ -n $golden_netlist ]] || echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "budget_rss_gb: $memory"
  echo "threads: $threads"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} >"$work/job.yaml"

# the wall budget is the checker's own, the time-out only catches a hang
status=0
start=$(date +%s)
(cd "$work" && timeout $((budget + 600)) eqcheck --config job.yaml) >"$work/run.txt" 2>&1 || status=$?
seconds=$(($(date +%s) - start))

case $status in
  0) meaning="equivalent" ;;
  1) meaning="not equivalent" ;;
  2) meaning="no answer" ;;
  3) meaning="netlist refused" ;;
  4) meaning="job, library or reference refused" ;;
  5) meaning="checker could not run" ;;
  124) meaning="stopped after $((budget + 600)) s" ;;
  *) meaning="exit status $status" ;;
esac

faults=()
[[ $status -eq 0 ]] || faults+=("$meaning (exit $status)")

# the report must agree with the exit status and have compared something
verdict=
claim=
if [[ ! -s $work/report.json ]]; then
  faults+=("no report")
elif ! jq -e .verdict "$work/report.json" >/dev/null 2>&1; then
  faults+=("report not readable")
else
  verdict=$(jq -r '.verdict' "$work/report.json")
  recorded=$(jq -r '.exit_code' "$work/report.json")
  claim=$(jq -r '.claim' "$work/report.json")
  [[ $recorded == "$status" ]] || faults+=("report exit code $recorded")
  if [[ $status -eq 0 ]]; then
    [[ $verdict == EQUIVALENT ]] || faults+=("verdict $verdict")
    compared=$(jq -r '.comparison.compare_points_compared' "$work/report.json")
    comparable=$(jq -r '.comparison.compare_points_comparable' "$work/report.json")
    [[ $compared =~ ^[0-9]+$ && $compared -gt 0 ]] || faults+=("no compare point compared")
    [[ $compared == "$comparable" ]] || faults+=("$compared of $comparable compare points compared")
    dropped=$(jq -r '.counted.instances_dropped | map(tostring) | join(" ")' "$work/report.json")
    let_off=$(jq -r '.counted.sinks_let_off' "$work/report.json")
    [[ $dropped == "0 0" ]] || faults+=("instances dropped by the checker (reference, netlist): $dropped")
    [[ $let_off == 0 ]] || faults+=("cells that only load a net let off by the checker: $let_off")
  fi
fi

{
  echo "design: $top, ${golden_netlist:-$list} against $netlist"
  echo "verdict: ${verdict:-none}, $meaning (exit $status)"
  echo "claim: ${claim:-none}"
  echo "clocks: ${clocks[*]}"
  echo "reset: ${reset:-none}${reset:+, held for $reset_cycles clocks}"
  echo "cells without an output taken out of the netlist copy: ${removed:-none}"
  echo "golden_x: $golden_x"
  echo "open values in the reference: $(if [[ -n $open_values ]]; then paste -sd ',' - <<<"$open_values" | sed 's/,/, /g'; else echo none; fi)"
  if jq -e .verdict "$work/report.json" >/dev/null 2>&1; then
    jq -r '"compare points: \(.comparison.compare_points_compared) of \(.comparison.compare_points_comparable), differences \(.comparison.differences_found)"' "$work/report.json"
    jq -r '(.comparison.differences // [])[:8][] | "  \(.golden) in the reference, \(.candidate) in the netlist, trace of \(.frames) frames"' "$work/report.json"
    jq -r '"run time: \(.resources.wall_s | floor) s on \(.resources.hardware_threads) threads, peak memory \(.resources.peak_rss_mb) MB"' "$work/report.json"
  else
    echo "run time: $seconds s"
  fi
} >"$work/summary.txt"
cat "$work/summary.txt"

if [[ ${#faults[@]} -ne 0 ]]; then
  grep -E 'Verdict|difference' "$work/run.txt" | tail -n 20 || true
  for fault in "${faults[@]}"; do
    echo "$netlist: $fault" >&2
  done
  case $status in
    0) exit 5 ;;
    124) exit 2 ;;
    [1-5]) exit "$status" ;;
    *) exit 5 ;;
  esac
fi
