#!/bin/bash
# Equivalence of a netlist with its RTL
#
# Usage: eqcheck.sh TOP FILE_LIST NETLIST FOLDER LIBS...
# EQCHECK_HINTS may name the folder of synthesis stages of the netlist, which
# the checker takes as hints, EQCHECK_BLACKBOX the modules that both sides
# leave as black boxes, and EQCHECK_PARAMETERS the top's parameters
# (NAME=VALUE) that synthesis was given. EQCHECK_BOXES_BY_PARAMETERS=1 names
# each black box by its parameters, for a netlist synthesized so.
# EQCHECK_OPEN_X=1 lets the netlist take any value where the RTL leaves one
# open (x), which the pass line then names. The checker refuses inputs in its
# working folder and paths through symbolic links, so it runs in the real
# path of FOLDER with its inputs in FOLDER/in.

set -euo pipefail

top=$1
file_list=$2
netlist=$3
folder=$4
shift 4
libs=("$@")
label="$top${EQCHECK_PARAMETERS:+ ($EQCHECK_PARAMETERS)}"

mkdir -p "$folder/in"
folder=$(realpath "$folder")
rm -rf "$folder/in/ref.v" "$folder/in/ref.v.boxes" "$folder/in/stages" "$folder/report.json"

# Write the reference from the RTL
echo "eqcheck: $label: reference from $file_list"
ref_options=()
for lib in "${libs[@]}"; do
  ref_options+=(--lib "$lib")
done
for module in ${EQCHECK_BLACKBOX:-}; do
  ref_options+=(--blackbox "$module")
done
for parameter in ${EQCHECK_PARAMETERS:-}; do
  ref_options+=(-G "$parameter")
done
if [ "${EQCHECK_BOXES_BY_PARAMETERS:-0}" = 1 ]; then
  ref_options+=(--boxes-by-parameters)
fi
gatesyn ref --top "$top" --ignore-assertions "${ref_options[@]}" \
  --findings "$folder/findings.txt" -o "$folder/in/ref.v" -f "$file_list" \
  > "$folder/ref.log" 2>&1 || { tail -n 20 "$folder/ref.log"; exit 1; }
cp "$netlist" "$folder/in/net.v"
hints=
if [ -n "${EQCHECK_HINTS:-}" ]; then
  cp -r "$EQCHECK_HINTS" "$folder/in/stages"
  hints="hints: ['in/stages']"
fi

# Write the job
golden_x=free
if [ "${EQCHECK_OPEN_X:-0}" = 1 ]; then
  golden_x=dont_care
fi
quoted_libs=$(printf "'%s', " "${libs[@]}")
cat > "$folder/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${quoted_libs%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
budget_wall_s: ${EQCHECK_WALL_S:-1800}
budget_rss_gb: ${EQCHECK_RSS_GB:-8}
threads: ${EQCHECK_THREADS:-4}
report_json: 'report.json'
$hints
JOB

# Prove; only exit 0 passes
echo "eqcheck: $label: proving $netlist, log in $folder/eqcheck.log"
cd "$folder"
rc=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || rc=$?
grep -h "Verdict" eqcheck.log | sed "s/^.*Verdict: /eqcheck: $label: /" || true

# Report the time and memory of the run
if [ -f report.json ]; then
  python3 -c "import json, sys; r = json.load(open('report.json')).get('resources'); \
print('eqcheck: %s: %.0f s, %.0f s of CPU, %.2f GB at most' % (sys.argv[1], \
r['wall_s'], r['cpu_s'], r['peak_rss_mb'] / 1024))" "$label" \
    || echo "eqcheck: $label: no run time or memory in report.json"
fi
if [ "$rc" -ne 0 ]; then
  tail -n 20 eqcheck.log
  echo "eqcheck: $label: FAILED (exit $rc)"
  exit 1
fi
echo "eqcheck: $label: equivalent"
