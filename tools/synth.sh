#!/usr/bin/env bash
set -euo pipefail

top=$1
sim_list=$2
sdc=$3
out=$4
threads=${SYNTH_THREADS:-8}
time_limit=${SYNTH_TIME_LIMIT:-3600}

mkdir -p "$out"
list=$out/$(basename "$sim_list" .f)_syn.f
rm -f "$list" "$out"/{run.json,log.txt,results.txt,estimate.txt,paths.txt,endpoints.txt} \
  "$out"/{cells.txt,memories.txt,self_check.txt,clocks.txt,summary.txt,"$top".v}

faults=()

# stages of an earlier run would be taken for this one's
if [[ -n ${SYNTH_STAGES:-} ]]; then
  rm -rf "$SYNTH_STAGES"
fi

# the synthesis list is the simulation list with each RAM wrapper swapped for
# the macro version beside it
swapped=()
if [[ ! -s $sim_list ]]; then
  faults+=("no simulation list $sim_list")
else
  while read -r line || [[ -n $line ]]; do
    if [[ $line == *.sv && -f ${line%.sv}_macro.sv ]]; then
      line=${line%.sv}_macro.sv
      swapped+=("$(basename "$line" .sv)")
    fi
    printf '%s\n' "$line"
  done <"$sim_list" >"$list"
  [[ ${#swapped[@]} -gt 0 ]] || faults+=("no RAM wrapper with a macro version in $sim_list")
fi

# run from the repository root because the file lists name paths from there
status=0
start=$(date +%s)
if [[ ${#faults[@]} -eq 0 ]]; then
  timeout "$time_limit" gatesyn --run-record "$out/run.json" tools/synth.tcl \
    "$top" "$list" "$sdc" "$out" "$threads" >"$out/log.txt" 2>&1 || status=$?
fi
seconds=$(($(date +%s) - start))

if [[ $status -eq 124 ]]; then
  faults+=("stopped after $time_limit s")
elif [[ $status -ne 0 ]]; then
  faults+=("exit status $status")
fi

# the record must exist and agree with the exit status
estimate=
if [[ ! -s $out/run.json ]]; then
  faults+=("no run record")
else
  end=$(jq -r '.end' "$out/run.json")
  recorded=$(jq -r '.exit_code' "$out/run.json")
  estimate=$(jq -r '.native // ""' "$out/run.json")
  [[ $end == pass ]] || faults+=("run record ends in $end")
  [[ $recorded == "$status" ]] || faults+=("run record exit code $recorded")
fi

# constraints that did not apply are faults, not warnings
if grep -E '^(ERROR|Warning): \[SDC-' "$out/log.txt" 2>/dev/null; then
  faults+=("constraints with warnings or errors")
fi

for report in results paths endpoints cells memories self_check clocks; do
  [[ -s $out/$report.txt ]] || faults+=("no $report report")
done
if [[ -n ${SYNTH_STAGES:-} && ! -s $SYNTH_STAGES/ladder.txt && ! -s $SYNTH_STAGES/ladder.txt.gz ]]; then
  faults+=("no stages in $SYNTH_STAGES")
fi

if [[ ${#faults[@]} -ne 0 ]]; then
  tail -n 20 "$out/log.txt" 2>/dev/null || true
  for fault in "${faults[@]}"; do
    echo "$list: $fault" >&2
  done
  exit 1
fi

# figures of the whole design
field() {
  awk -v key="$1" 'index($0, key " ") == 1 { print $NF; found = 1 } END { exit !found }' \
    "$out/results.txt"
}
cells=$(field cells)
registers=$(field registers)
area=$(field area)
ideal_slack=$(field 'worst slack')
ideal_tns=$(field 'total negative slack')
memory=$(grep -E '^peak memory' "$out/results.txt" | sed 's/^peak memory //')

# the slack by the estimate of the layout, with wires, clock tree and port buffers
if [[ $estimate =~ met\ with\ ([0-9.]+)\ ns\ to\ spare ]]; then
  layout_slack=${BASH_REMATCH[1]}
elif [[ $estimate =~ (missed|short)\ by\ ([0-9.]+)\ ns ]]; then
  layout_slack=-${BASH_REMATCH[2]}
else
  echo "$list: slack of the layout estimate not understood: $estimate" >&2
  exit 1
fi

macros=$(awk '$NF ~ /^RM_IHPSG13_/ { printf "%s%s x %s", sep, $1, $NF; sep = ", " }' "$out/cells.txt")
macro_area=$(awk '$NF ~ /^RM_IHPSG13_/ { sum += $2 } END { printf "%.0f", sum }' "$out/cells.txt")
proof=$(awk '/^self-check/ { print $2 }' "$out/self_check.txt")

# latest paths after repair, by the estimate of the layout, all kinds together;
# the estimate holds at most four paths of each kind
estimate_paths=$(awk '
  /^Path from / {
    line = $0
    sub(/^Path from /, "", line)
    split(line, ends, ": starts at ")
    split(ends[1], points, " to ")
    printf "%s\t%s\t%s\n", $NF, points[1], points[2]
  }
' "$out/estimate.txt" | sort -g -k1,1 | head -n 10 |
  awk -F '\t' '{ printf "  %d. slack %s ns, from %s to %s\n", NR, $1, $2, $3 }')
# The estimate is empty for a design without operators, such as a register
# pipeline, and gatesyn then times the netlist without wires. Only that case,
# which the run record names, may go without paths.
critical_estimate=$(head -n 1 <<<"$estimate_paths" | cut -d, -f2-)
if [[ -z $estimate_paths ]]; then
  no_operator='the estimate, by which it was built, did not hold this path'
  if [[ -f $out/estimate.txt && ! -s $out/estimate.txt && $estimate == *"$no_operator"* ]]; then
    estimate_paths="  none, the estimate holds no operator, so the slack above times the netlist without wires"
    critical_estimate=" none in the estimate, which holds no operator"
  else
    echo "$list: no path in the estimate report" >&2
    exit 1
  fi
fi

# worst endpoints of the netlist as written, before repair
netlist_paths=$(awk '
  /^Endpoint / { end = $2; sub(/,$/, "", end); slack = $4 }
  /^Startpoint / { start = $2; sub(/,$/, "", start); n++; printf "  %d. slack %s ns, from %s to %s\n", n, slack, start, end }
' "$out/paths.txt")
# Ten paths are expected, or every endpoint of a design that times fewer,
# such as the reset synchronizer.
endpoint_count=$(grep -c '^Endpoint ' "$out/endpoints.txt" || true)
expected_paths=$((endpoint_count < 10 ? endpoint_count : 10))
if [[ -z $netlist_paths || $(wc -l <<<"$netlist_paths") -lt $expected_paths ]]; then
  echo "$list: fewer than $expected_paths paths in the path report" >&2
  exit 1
fi

# the margin held back for layout, as setup uncertainty in the constraints
margins=$(awk '$1 == "set_clock_uncertainty" && $2 == "-setup" { print $3 }' "$sdc")
if [[ -z $margins ]]; then
  margin=0
elif [[ $margins =~ ^[0-9]+(\.[0-9]+)?$ ]]; then
  margin=$margins
else
  echo "$list: setup uncertainty in $sdc not understood: $margins" >&2
  exit 1
fi
clock_slack=$(awk -v slack="$layout_slack" -v margin="$margin" 'BEGIN { printf "%.3f", slack + margin }')

# a clock missed by far makes the build aim at a longer period
if grep -q 'FLOW-042' "$out/log.txt"; then
  aim="a longer period than the clock, which is missed by over 15 percent"
else
  aim="the clock as given"
fi

# the verdict follows the estimate, which the netlist was built for, against
# the clock itself; the margin for layout is reported beside it
if awk -v slack="$clock_slack" 'BEGIN { exit !(slack < 0) }'; then
  verdict=missed
else
  verdict=met
fi
if awk -v slack="$layout_slack" 'BEGIN { exit !(slack < 0) }'; then
  margin_verdict="missed by $(awk -v slack="$layout_slack" 'BEGIN { printf "%.3f", -slack }') ns"
else
  margin_verdict=met
fi

{
  echo "design: $top, $sim_list with ${swapped[*]} as macros ($list)"
  echo "modules built in place with their borders kept: ${SYNTH_KEEP_MODULES:-none}"
  awk '{ printf "clock: %s, %.3f ns (%.1f MHz)\n", $1, $2, 1000 / $2 }' "$out/clocks.txt"
  echo "corner: slow (1.08 V, 125 C), constraints $sdc"
  echo "setup: $verdict"
  echo "layout margin: $margin ns held back as setup uncertainty, $margin_verdict"
  echo "built for: $aim"
  echo "slacks below: with the layout margin held back, unless said otherwise"
  echo "worst setup slack before repair, netlist as written (ideal clock, wires by fan-out): $ideal_slack ns (total negative $ideal_tns ns)"
  echo "worst setup slack after repair, layout estimate (buffers, wires, clock tree, port buffers): $layout_slack ns, $clock_slack ns against the clock itself"
  echo "worst hold slack: not reported, hold is not timed before clock tree synthesis"
  echo "cells: $cells ($registers registers)"
  echo "area: $area um^2, of which macros $macro_area um^2"
  echo "macros: ${macros:-none}"
  echo "critical path before repair:$(head -n 1 <<<"$netlist_paths" | cut -d, -f2-)"
  echo "critical path after repair:$critical_estimate"
  echo "$(wc -l <<<"$netlist_paths" | sed 's/^10$/ten/') worst endpoints before repair, netlist as written:"
  echo "$netlist_paths"
  echo "ten latest paths after repair, layout estimate (at most four of each kind, port or register to port or register):"
  echo "$estimate_paths"
  echo "self-check: $proof"
  echo "run time: $seconds s on $threads threads, peak memory $memory"
} >"$out/summary.txt"
cat "$out/summary.txt"
