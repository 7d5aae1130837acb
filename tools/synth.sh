#!/usr/bin/env bash
# usage: tools/synth.sh TOP FILELIST SDC OUTDIR [-GNAME=VALUE ...]
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 TOP FILELIST SDC OUTDIR [-GNAME=VALUE ...]" >&2
  exit 2
fi
top=$1
filelist=$2
sdc=$3
out=$4
shift 4
here=$(cd "$(dirname "$0")" && pwd)

command -v gatesyn >/dev/null || { echo "synth: gatesyn is not on PATH" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set, so the ASAP7 platform cannot be found" >&2; exit 1; }
platform=$FLOW_HOME/platforms/asap7
for need in "$filelist" "$sdc" "$platform/lib/NLDM" "$platform/lef"; do
  [ -e "$need" ] || { echo "synth: missing $need" >&2; exit 1; }
done

mkdir -p "$out/ref"
rm -f "$out/$top.v" "$out/report.txt" "$out/summary.txt" "$out/ref/$top.ref.v"

# what the unit proofs need to write each kept unit's own reference
keep=$(echo ${SYNTH_KEEP:-})
echo "$filelist" > "$out/filelist.txt"
printf '%s\n' "$@" > "$out/params.txt"
echo "$keep" > "$out/keep.txt"
set +e
gatesyn "$here/synth.tcl" "$top" "$out" "$sdc" "$platform" "$@" -f "$filelist" > "$out/synth.log" 2>&1
status=$?
set -e

fail() {
  echo "synth: FAILED $top: $*" >&2
  exit 1
}
[ "$status" -eq 0 ] || fail "exit $status, see $out/synth.log"
for need in "$out/$top.v" "$out/ref/$top.ref.v" "$out/report.txt"; do
  [ -s "$need" ] || fail "no $need"
done

# one value from each report section, and the clock check of FLOW-040
report=$out/report.txt
for section in results "worst slack" cells estimate paths end; do
  grep -qx "== $section" "$report" || fail "report section '$section' missing in $report"
done
cells=$(awk '/^== results/{r=1} r && $1=="cells"{print $2; exit}' "$report")
registers=$(awk '/^== results/{r=1} r && $1=="registers"{print $2; exit}' "$report")
area=$(awk '/^== results/{r=1} r && $1=="area"{print $2; exit}' "$report")
ideal=$(awk '/^== worst slack/{r=1; next} r && /^worst slack/{print $3; exit}' "$report")
macros=$(awk '/^== cells/{r=1} /^== estimate/{r=0} r && $NF ~ /^fake(ram|regfile)/{n += $1; k = k $1 "x" $NF " "} END{printf "%d %s", n, k}' "$report")
for value in cells registers area ideal; do
  [[ ${!value} =~ ^-?[0-9.]+$ ]] || fail "unparsed $value in $report"
done
summary=$(grep -E '\[FLOW-040\]' "$out/synth.log" | tail -n 1 || true)
[ -n "$summary" ] || fail "no timing summary (FLOW-040) in $out/synth.log"
if [[ $summary =~ is\ met\ with\ ([0-9.]+)\ ps ]]; then
  slack=${BASH_REMATCH[1]}
elif [[ $summary =~ (missed|short)[^0-9]*([0-9.]+)\ ps ]]; then
  slack=-${BASH_REMATCH[2]}
else
  fail "unparsed timing summary: $summary"
fi

{
  echo "top $top"
  echo "params ${*:-default}"
  echo "kept ${keep:-none}"
  echo "cells $cells"
  echo "registers $registers"
  echo "area_um2 $area"
  echo "macros ${macros%% *}"
  echo "macro_list ${macros#* }"
  echo "slack_ps $slack"
  echo "slack_ideal_ps $ideal"
} > "$out/summary.txt"

if [[ $slack == -* ]] || ! grep -q 'is met' <<<"$summary"; then
  fail "clock not met: $summary"
fi
printf 'synth: %-14s cells %-7s area %-10s macros %-3s slack %s ps (ideal clock %s ps)\n' \
  "$top" "$cells" "$area" "${macros%% *}" "$slack" "$ideal"
