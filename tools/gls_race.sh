#!/usr/bin/env bash
set -euo pipefail

top=$1
list=$2
sdc=$3
timing_sdc=$4
testbench=$5
out=$6
threads=${SYNTH_THREADS:-3}
first=${RACE_FIRST_PS:--12000}
last=${RACE_LAST_PS:-1000}
step=${RACE_STEP_PS:-20}
seed=${RACE_SEED:-11}

cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

# registers that the fall of rst_n may meet in their setup or hold window:
# the synchronizer and the access flag, which the same fall clears, and the
# posted table write
allowed='^u_reset_sync\.sync_q\[[0-9]+\]\$|^u_regs\.access_q\$|^u_regs\.table_write_q\$'
watched='^u_regs\.(shift|mult)_table\[|^u_regs\.table_write_q\$'

mkdir -p "$out"
rm -f "$out"/{run.json,synth.log,results.txt,"$top".v,"$top".sdf,timing.log,fanin.txt} \
  "$out"/{fanin_others.txt,fanin_tables.txt,race.log,violations.txt,offsets.txt,summary.txt}
faults=()

fail() {
  for fault in "$@"; do
    echo "FAIL gls-race: $fault" >&2
  done
  exit 1
}

# unit netlist, slow corner
status=0
gatesyn --run-record "$out/run.json" tools/unit_synth.tcl "$top" "$list" "$sdc" "$out" \
  "$threads" >"$out/synth.log" 2>&1 || status=$?
[[ $status -eq 0 ]] || fail "synthesis exit status $status (log $out/synth.log)"
[[ -s $out/run.json && $(jq -r '.end' "$out/run.json") == pass ]] ||
  fail "synthesis run record missing or not ending in pass"
[[ -s $out/$top.v ]] || fail "no netlist"

# fan-in of the table registers, then the delays
status=0
RACE_TOP=$top RACE_OUT=$out RACE_SDC=$timing_sdc laypnr -exit tools/race_timing.tcl \
  >"$out/timing.log" 2>&1 || status=$?
[[ $status -eq 0 ]] || fail "timing exit status $status (log $out/timing.log)"
[[ -s $out/$top.sdf ]] || fail "no SDF"
table_pins=$(sed -n 's/^table data pins: //p' "$out/fanin.txt")
[[ $table_pins =~ ^[0-9]+$ && $table_pins -gt 0 ]] || fail "no table register found in the netlist"
others_reached=$(grep -c '/D (' "$out/fanin_others.txt" || true)
tables_reached=$(grep -c '/D (' "$out/fanin_tables.txt" || true)
[[ $others_reached -gt 0 ]] || fail "no register reached from rst_n, so the fan-in query is not trusted"
if grep -q '^Startpoint: rst_n' "$out/fanin.txt" || [[ $tables_reached -ne 0 ]]; then
  grep -m 1 '^Endpoint:' "$out/fanin.txt" >&2
  faults+=("a path runs from rst_n to a data pin of the tables")
elif ! grep -q '^No paths found' "$out/fanin.txt"; then
  fail "fan-in report not understood ($out/fanin.txt)"
fi

# Timed run with X on a violated register. Where the netlist has the posted
# write, the testbench settles its X to a drawn value.
defines=()
grep -q 'u_regs\.table_write_q' "$out/$top.v" && defines+=(+define+FK_RACE_POSTED_WRITE)
status=0
poppy sim --timescale-override 1ns/1ps --top fk_seq_race_tb --threads 1 --build-threads 2 \
  --cache "$out/cache" --seed "$seed" -sdf_mtm max -sdf "max:fk_seq_race_tb.dut=$out/$top.sdf" \
  +neg_tchk -tchk_xgen -tchk_report "$out/violations.txt" "${defines[@]}" \
  rtl/cfg/fk_cfg_gf32_pkg.sv rtl/fk_pkg.sv "$out/$top.v" -v "$cells/sg13g2_udp.v" \
  -v "$cells/sg13g2_stdcell.v" "$testbench" +SEED="$seed" +FIRST_PS="$first" \
  +LAST_PS="$last" +STEP_PS="$step" >"$out/race.log" 2>&1 || status=$?
[[ $status -eq 0 ]] || faults+=("simulation exit status $status")
grep -q '^ERROR' "$out/race.log" && faults+=("errors in $out/race.log")
grep -q '^TEST race PASSED' "$out/race.log" || faults+=("no pass line in $out/race.log")

# the whole netlist must be annotated
annotation=$(grep -m 1 '^\[sdf\]' "$out/race.log" || true)
if [[ $annotation =~ cells\ ([0-9]+)/([0-9]+)\ matched\ \(0\ not\ found,\ 0\ CELLTYPE\ mismatch\) &&
  ${BASH_REMATCH[1]} == "${BASH_REMATCH[2]}" && $annotation == *"parse errors 0"* &&
  $annotation == *"0 unresolved"* ]]; then
  :
else
  fail "SDF not fully annotated: ${annotation:-no annotation line}"
fi
[[ -s $out/violations.txt ]] && head -n 1 "$out/violations.txt" | grep -q $'^t\tinstance\tcell\tcheck' ||
  fail "no timing check report"
offsets=$(sed -n 's/^RESULT offsets=\([0-9]*\) failed=[0-9]*$/\1/p' "$out/race.log")
[[ -n $offsets ]] || fail "no result line in $out/race.log"

# each violation goes to the race whose fall of rst_n came last before it
awk -F '\t' -v allowed="$allowed" -v watched="$watched" '
  FNR == NR {
    if ($0 ~ /^RACE /) {
      n++
      for (i = 2; i <= split($0, words, " "); i++) {
        split(words[i], pair, "=")
        field[n, pair[1]] = pair[2]
      }
    }
    next
  }
  FNR == 1 { next }
  {
    name = $2
    sub(/^fk_seq_race_tb\.dut\./, "", name)
    race = 0
    for (i = 1; i <= n; i++) if (field[i, "fall_ps"] + 0 <= $1 + 0) race = i
    kind = name
    sub(/\[[0-9]+\]/, "[]", kind)
    sub(/\$.*/, "", kind)
    hits[race, kind]++
    if (name !~ allowed) bad[race]++
    if (name ~ watched) window[race]++
  }
  END {
    for (i = 1; i <= n; i++) {
      offset = field[i, "offset_ps"]
      if (!(offset in seen)) { seen[offset] = 1; order[++count] = offset }
      text = ""
      for (key in hits) {
        split(key, part, SUBSEP)
        if (part[1] == i) text = text sprintf(" %s:%d", part[2], hits[key])
      }
      settle = field[i, "settled"] == "none" ? "" : " settled " field[i, "settled"]
      line[offset] = line[offset] sprintf("%s %s%s%s", field[i, "table"], field[i, "outcome"], settle, \
        text == "" ? "" : " (" substr(text, 2) ")") "; "
      if (bad[i] || (field[i, "outcome"] != "old" && field[i, "outcome"] != "new") || \
          field[i, "others_changed"] != 0) failed[offset] = 1
      if (window[i]) reached[offset] = 1
    }
    for (i = 1; i <= count; i++) {
      offset = order[i]
      printf "%s %s %s\n", offset, failed[offset] ? "FAIL" : "pass", substr(line[offset], 1, \
        length(line[offset]) - 2)
      nfailed += failed[offset] ? 1 : 0
      nreached += reached[offset] ? 1 : 0
    }
    printf "offsets %d, failed %d, in the window of a table register or the posted write %d\n", \
      count, nfailed, nreached > "/dev/stderr"
    for (key in hits) {
      split(key, part, SUBSEP)
      if (part[1] == 0) printf "violation before the sweep on %s\n", part[2] > "/dev/stderr"
    }
  }
' "$out/race.log" "$out/violations.txt" >"$out/offsets.txt" 2>"$out/summary.txt"

totals=$(sed -n '1s/^offsets \([0-9]*\), failed \([0-9]*\), .* \([0-9]*\)$/\1 \2 \3/p' "$out/summary.txt")
[[ -n $totals ]] || fail "no totals in $out/summary.txt"
read -r counted failed reached <<<"$totals"
[[ $counted == "$offsets" ]] || fail "offsets in the violation table ($counted) and the log ($offsets) differ"
[[ $failed -eq 0 ]] || faults+=("$failed of $offsets offsets failed ($out/offsets.txt)")
[[ $reached -gt 0 ]] || faults+=("no offset met the setup or hold window of a table register or the posted write")
grep -q '^violation before the sweep' "$out/summary.txt" && faults+=("timing violations before the sweep")

{
  echo "netlist: $top, $(awk '$1 == "cells" { print $2 }' "$out/results.txt") cells, slow corner"
  echo "table data pins reached from rst_n: $tables_reached of $table_pins"
  echo "other data pins reached from rst_n: $others_reached"
  echo "sweep: $first to $last ps in steps of $step ps, seed $seed"
  grep '^OUTCOME' "$out/race.log" | sed 's/^OUTCOME /outcome /'
  if [[ ${#defines[@]} -gt 0 ]]; then
    sed -n 's/^SETTLED zero=\([0-9]*\) one=\([0-9]*\)$/posted write settled: \1 times to 0, \2 to 1/p' "$out/race.log"
  else
    echo "posted write settled: no posted write in the netlist"
  fi
  echo "violations: $(($(wc -l <"$out/violations.txt") - 1))"
  awk -F '\t' 'NR > 1 { name = $2; sub(/^fk_seq_race_tb\.dut\./, "", name); sub(/\[[0-9]+\]/, "[]", name); sub(/\$.*/, "", name); count[name]++ }
    END { for (name in count) printf "  %s %d\n", name, count[name] }' "$out/violations.txt" | sort
} >>"$out/summary.txt"
cat "$out/summary.txt"

if [[ ${#faults[@]} -ne 0 ]]; then
  grep -m 10 ' FAIL ' "$out/offsets.txt" >&2 || true
  fail "${faults[@]}"
fi
echo "PASS gls-race: $offsets offsets"
