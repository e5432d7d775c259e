#!/usr/bin/env bash
set -euo pipefail

top=$1
out=$2
seconds=$3

reports=$out/reports/ihp-sg13g2/$top/base
logs=$out/logs/ihp-sg13g2/$top/base
results=$out/results/ihp-sg13g2/$top/base
signoff=$reports/6_signoff.rpt
corners=(slow fast)
checks=(setup hold recovery removal)

faults=()
fault() {
  faults+=("$*")
}

# the body of one section of the sign-off report, without its heading
section() {
  awk -v name="$1" '
    /^== / { inside = (substr($0, 4) == name); if (inside) found = 1; next }
    inside && NF { print }
    END { exit !found }
  ' "$signoff"
}

[[ -s $signoff ]] || { echo "$top: no sign-off report $signoff" >&2; exit 1; }
for file in 6_final.v 6_final.def 6_final.gds 6_final.spef; do
  [[ -s $results/$file ]] || fault "no $file"
done

# size
size=$(section size) || fault "no size section"
die=$(sed -nE 's/^die ([0-9.]+) x ([0-9.]+) um$/\1 x \2 um/p' <<<"$size")
[[ -n $die ]] || fault "die size not understood"
declare -A count area
for kind in logic register macro physical; do
  line=$(grep -E "^$kind cells [0-9]+ area [0-9.]+ um2$" <<<"$size" || true)
  if [[ -z $line ]]; then
    fault "no $kind cells in the size section"
    continue
  fi
  read -r _ _ count[$kind] _ area[$kind] _ <<<"$line"
done

# wiring, from the design and the router's last report
wiring=$(section wiring) || fault "no wiring section"
if [[ $wiring =~ ^nets\ ([0-9]+)\ unrouted\ ([0-9]+)$ ]]; then
  nets=${BASH_REMATCH[1]}
  unrouted=${BASH_REMATCH[2]}
else
  fault "wiring section not understood: $wiring"
fi
drc=$(jq -r '.["detailedroute__route__drc_errors"] // empty' "$logs/5_2_route.json" 2>/dev/null || true)
[[ $drc =~ ^[0-9]+$ ]] || fault "no count of routing violations in $logs/5_2_route.json"
drc_uncounted=$(jq -r '.["detailedroute__route__drc_errors_not_counted"] // empty' "$logs/5_2_route.json" 2>/dev/null || true)
[[ $drc_uncounted =~ ^[0-9]+$ ]] || fault "no count of uncounted routing violations in $logs/5_2_route.json"

# opens within routed nets, from the router's check of the final metal
wiring_faults=$(sed -nE 's/^faults ([0-9]+)$/\1/p' "$reports/wiring_check.txt" 2>/dev/null || true)
[[ $wiring_faults =~ ^[0-9]+$ ]] || fault "no fault count in $reports/wiring_check.txt"

# supply nets
grid=$(section "power grid") || fault "no power grid section"
open_supplies=()
for net in VDD VSS; do
  if grep -qx "$net connected" <<<"$grid"; then
    :
  elif grep -q "^$net open: " <<<"$grid"; then
    open_supplies+=("$net")
  else
    fault "no line on $net in the power grid section"
  fi
done

# worst slack of each check at each corner
declare -A slack path
no_reset_paths=()
for corner in "${corners[@]}"; do
  for check in "${checks[@]}"; do
    body=$(section "$check $corner") || { fault "no $check section for the $corner corner"; continue; }
    if [[ $body =~ ^slack\ (-?[0-9.]+)\ ns\ from\ (.+)\ to\ (.+)$ ]]; then
      slack[$check.$corner]=${BASH_REMATCH[1]}
      path[$check.$corner]="${BASH_REMATCH[2]} to ${BASH_REMATCH[3]}"
    elif [[ -z $body && ( $check == recovery || $check == removal ) ]]; then
      no_reset_paths+=("$check.$corner")
    else
      fault "$check at the $corner corner not understood: ${body:-no path}"
    fi
  done
done

# every asynchronous pin that is not tied off must end a recovery check, or be
# listed as reached from a port only
pins=$(section "asynchronous pins") || fault "no section on asynchronous pins"
counts=$(head -n 1 <<<"$pins")
if [[ $counts =~ ^tied\ ([0-9]+)\ checked\ ([0-9]+)\ from_port\ ([0-9]+)\ unchecked\ ([0-9]+)$ ]]; then
  async_tied=${BASH_REMATCH[1]}
  async_checked=${BASH_REMATCH[2]}
  async_from_port=${BASH_REMATCH[3]}
  async_unchecked=${BASH_REMATCH[4]}
else
  fault "asynchronous pins not understood: $counts"
fi
# A recovery or removal section may be empty only in a design whose
# asynchronous pins are all tied off, such as the CN store, whose registers
# have no reset.
if [[ ${#no_reset_paths[@]} -gt 0 ]]; then
  if [[ ${async_checked:-1} -eq 0 && ${async_from_port:-1} -eq 0 && ${async_unchecked:-1} -eq 0 ]]; then
    for key in "${no_reset_paths[@]}"; do
      path[$key]="no path, every asynchronous pin tied off"
    done
  else
    fault "empty sections (${no_reset_paths[*]}) in a design with asynchronous pins that are not tied off"
  fi
fi
port_pins=$(sed -n 's/^from port //p' <<<"$pins" | awk '{ printf "%s%s from %s", sep, $2, $1; sep = ", " }')
if [[ -n ${async_from_port:-} && $(grep -c '^from port ' <<<"$pins") -ne $async_from_port ]]; then
  fault "asynchronous pins from a port do not match their count"
fi

# The constraints cut rst_n only where the reset synchronizer takes it, so a
# pin reached from a port only must lie in that synchronizer.
stray_port_pins=$(sed -n 's/^from port //p' <<<"$pins" | awk '$2 !~ /^u_reset_sync\./ { n++ } END { print n + 0 }')

# run time and peak memory of each step, from the flow's timing lines
steps=$(grep -h -E '^Elapsed time: .*Peak memory: [0-9]+KB\.$' "$logs"/*.log 2>/dev/null | wc -l)
[[ $steps -ge 10 ]] || fault "only $steps timed steps in $logs"
peak=$(grep -h -oE 'Peak memory: [0-9]+KB' "$logs"/*.log 2>/dev/null |
  awk '{ kb = $3 + 0; if (kb > max) max = kb } END { printf "%.1f", max / 1048576 }')

if [[ ${#faults[@]} -ne 0 ]]; then
  for message in "${faults[@]}"; do
    echo "$top: $message" >&2
  done
  exit 1
fi

# verdict
misses=()
[[ $unrouted -eq 0 ]] || misses+=("$unrouted unrouted nets")
[[ $drc -eq 0 ]] || misses+=("$drc routing violations")
[[ $drc_uncounted -eq 0 ]] || misses+=("$drc_uncounted routing violations left out of the router's count")
[[ $wiring_faults -eq 0 ]] || misses+=("$wiring_faults wiring faults")
[[ ${#open_supplies[@]} -eq 0 ]] || misses+=("supply nets not connected: ${open_supplies[*]}")
[[ $async_unchecked -eq 0 ]] ||
  misses+=("$async_unchecked asynchronous pins without a recovery check")
[[ $async_checked -gt 0 || ${#no_reset_paths[@]} -gt 0 ]] || misses+=("no recovery check at all")
[[ $stray_port_pins -eq 0 ]] ||
  misses+=("$stray_port_pins asynchronous pins reached from a port only outside the reset synchronizer")
# The sign decides, so a slack printed as -0.000 is negative too.
for key in "${!slack[@]}"; do
  if [[ ${slack[$key]} == -* ]]; then
    misses+=("${key%.*} at the ${key#*.} corner, slack ${slack[$key]} ns")
  fi
done

{
  echo "design: $top, $results"
  echo "verdict: $([[ ${#misses[@]} -eq 0 ]] && echo met || echo "missed (${misses[*]})")"
  echo "die: $die"
  echo "cells: $((count[logic] + count[register])) (${count[register]} registers), ${count[macro]} macros, ${count[physical]} fill and tap cells"
  awk -v logic="${area[logic]}" -v register="${area[register]}" -v macro="${area[macro]}" \
    'BEGIN { printf "area: %.0f um^2 of cells, of which macros %.0f um^2\n", logic + register + macro, macro }'
  echo "nets: $nets, unrouted $unrouted"
  echo "routing violations: $drc, $drc_uncounted left out of the router's count"
  echo "wiring faults (opens, dead ends, rings, joints): $wiring_faults"
  echo "supply nets: $([[ ${#open_supplies[@]} -eq 0 ]] && echo "VDD and VSS connected" || echo "open: ${open_supplies[*]}")"
  echo "asynchronous pins: $async_checked with a recovery check, $async_unchecked without, $async_tied tied off, $async_from_port reached from a port only${port_pins:+ ($port_pins)}"
  for corner in "${corners[@]}"; do
    for check in "${checks[@]}"; do
      if [[ -n ${slack[$check.$corner]:-} ]]; then
        echo "$check $corner: ${slack[$check.$corner]} ns, ${path[$check.$corner]}"
      else
        echo "$check $corner: ${path[$check.$corner]}"
      fi
    done
  done
  echo "run time: $seconds s, peak memory of a step $peak GB"
} >"$out/summary.txt"
cat "$out/summary.txt"
