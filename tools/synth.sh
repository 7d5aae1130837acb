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

command -v gatesyn >/dev/null || { echo "synth: gatesyn is not on PATH" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set, so the ASAP7 platform cannot be found" >&2; exit 1; }
platform=$FLOW_HOME/platforms/asap7
nldm=$platform/lib/NLDM
for need in "$filelist" "$sdc" "$nldm" "$platform/lef"; do
  [ -e "$need" ] || { echo "synth: missing $need" >&2; exit 1; }
done

# slow corner, standard cells first because the first library sets the time unit (ps)
libs=(
  "$nldm/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$nldm/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$nldm/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for macro in "$nldm"/fakeram*.lib "$nldm"/fakeregfile*.lib; do
  libs+=("$macro")
done
lefs=("$platform/lef/asap7_tech_1x_201209.lef" "$platform/lef/asap7sc7p5t_28_R_1x_220121a.lef")
for macro in "$platform"/lef/fakeram*.lef "$platform"/lef/fakeregfile*.lef; do
  lefs+=("$macro")
done

args=(--top "$top" --sdc "$sdc" --same-polarity --threads "${SYNTH_THREADS:-8}")
for lib in "${libs[@]}"; do args+=(--lib "$lib"); done
for lef in "${lefs[@]}"; do args+=(--lef "$lef"); done
# the platform's own exclusions
for cell in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do args+=(--dont-use "$cell"); done

mkdir -p "$out"
rm -f "$out/$top.v" "$out/$top.stat"
set +e
gatesyn "${args[@]}" --stat "$out/$top.stat" -o "$out/$top.v" "$@" -f "$filelist" 2>&1 | tee "$out/synth.log"
status=${PIPESTATUS[0]}
set -e

if [ "$status" -ne 0 ] || [ ! -s "$out/$top.v" ]; then
  echo "synth: FAILED (exit $status), see $out/synth.log" >&2
  exit 1
fi
summary=$(grep -E '\[FLOW-040\]' "$out/synth.log" || true)
if [ -z "$summary" ]; then
  echo "synth: FAILED, no timing summary (FLOW-040) in $out/synth.log" >&2
  exit 1
fi
if ! grep -q 'is met' <<<"$summary"; then
  echo "synth: FAILED, clock not met: $summary" >&2
  exit 1
fi
echo "synth: netlist $out/$top.v"
echo "synth: $summary"
