#!/usr/bin/env bash
# usage: tools/equiv.sh TOP SYNTH_DIR NETLIST OUTDIR [GOLDEN_NETLIST]
# proves NETLIST (synthesized or routed) equal to the reference that tools/synth.sh wrote into SYNTH_DIR,
# or, given GOLDEN_NETLIST, equal to that netlist register by register
set -euo pipefail

if [ $# -ne 4 ] && [ $# -ne 5 ]; then
  echo "usage: $0 TOP SYNTH_DIR NETLIST OUTDIR [GOLDEN_NETLIST]" >&2
  exit 2
fi
top=$1
synth=$2
netlist=$3
out=$4
golden_netlist=${5:-}

command -v eqcheck >/dev/null || { echo "equiv: eqcheck is not on PATH" >&2; exit 1; }
[ -n "${FLOW_HOME:-}" ] || { echo "equiv: FLOW_HOME is not set" >&2; exit 1; }
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
ref=$synth/ref/$top.ref.v
for need in "$ref" "$ref.boxes" "${ref%.v}.found" "$synth/stages" "$netlist" $golden_netlist; do
  [ -e "$need" ] || { echo "equiv: missing $need" >&2; exit 1; }
done

# the checker refuses links and inputs in its own folder, so it runs in the real
# folder with every input copied one folder below
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$ref" "$ref.boxes" "$out/in/"
cp "$netlist" "$out/in/netlist.v"
cp -r "$synth/stages" "$out/in/stages"
libs=()
for lib in "$nldm"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib \
           "$nldm"/fakeram7_*.lib "$nldm"/fakeregfile_*.lib; do
  name=$(basename "$lib" .gz)
  case $lib in
    *.gz) gzip -dc "$lib" > "$out/in/$name" ;;
    *) cp "$lib" "$out/in/$name" ;;
  esac
  libs+=("'in/$name'")
done

# reads past the end of an array give x in the reference, and any value may stand for it there
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "${ref%.v}.found"; then
  golden_x=dont_care
fi

# netlist against netlist: the layout only buffers, sizes and places, so every register
# pairs with its own and the proof is one of the logic between registers
if [ -n "$golden_netlist" ]; then
  cp "$golden_netlist" "$out/in/golden.v"
  golden=golden.v
  golden_x=free
  claim="registers: paired
mode: strict"
else
  golden=$top.ref.v
  claim="mode: replace
golden_x: $golden_x
coarse_cells: true
hints: ['in/stages']"
fi

cat > "$out/job.yaml" <<EOF
input_paths:
  - ['in/$golden', 'in/$top.ref.v.boxes']
  - ['in/netlist.v', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
$claim
clock: ['i_clk']
threads: ${EQUIV_THREADS:-1}
budget_wall_s: ${EQUIV_BUDGET_S:-1800}
$([ -n "${EQUIV_RSS_GB:-}" ] && echo "budget_rss_gb: $EQUIV_RSS_GB")
report_json: 'report.json'
log_file: 'check.log'
EOF

set +e
(cd "$out" && eqcheck --config job.yaml) > "$out/equiv.log" 2>&1
status=$?
set -e
case $status in
  0) result=equivalent ;;
  1) result=different ;;
  2) result=no-answer ;;
  *) result=refused-$status ;;
esac
echo "$result golden_x=$golden_x" > "$out/result.txt"
echo "equiv: $top $result (exit $status, golden_x $golden_x), see $out/equiv.log"
[ "$status" -eq 0 ]
