#!/usr/bin/env bash
# Usage: mutant_equiv.sh OUT_DIR MUTANT_ID TOP FILELIST [WRAPPER...]
# Exit 0 means the netlist of the mutated copy equals the unchanged RTL after reset.
set -euo pipefail
out=$(realpath -m "$1")
id=$2
top=$3
list=$4
shift 4
root=$(cd "$(dirname "$0")/.." && pwd)

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
if [ -z "$row" ]; then
  echo "no mutant $id" >&2
  exit 5
fi
file=$(cut -f3 <<< "$row")
old=$(cut -f6 <<< "$row")
new=$(cut -f7 <<< "$row")

work=$out/$id
rm -rf "$work"
mkdir -p "$work/in/st"
cp -r "$root/rtl" "$work/tree"
OLD=$old NEW=$new python3 - "$work/tree/${file#rtl/}" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
hits = [i for i, text in enumerate(lines) if text == os.environ["OLD"]]
if len(hits) != 1:
    sys.exit(f"the old text occurs {len(hits)} times in {path}")
lines[hits[0]] = os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

# a wrapper joins the mutated unit to the units that read it, and is taken unchanged
wrappers=()
for wrapper in "$@"; do
  wrappers+=("$root/$wrapper")
done

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=(asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeregfile_128x64.lib)
lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib_dir/$lib")
  lib_list+="${lib_list:+, }'$lib_dir/$lib'"
done

cd "$work"
gatesyn --top "$top" "${lib_args[@]}" --same-polarity --threads "${SYNTH_THREADS:-1}" --stages in/st \
  -o in/net.v -F "tree/${list#rtl/}" "${wrappers[@]}" > synth.log 2>&1
gatesyn ref --top "$top" "${lib_args[@]}" -o in/ref.v --findings in/ref.findings \
  -F "$root/$list" "${wrappers[@]}" > ref.log 2>&1

# Out-of-range indexes are x in the reference, so x is taken as free to match.
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: reset
reset: {rst_n: 0}
reset_cycles: 1
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/st']
threads: ${EQUIV_THREADS:-1}
budget_wall_s: ${EQUIV_WALL_S:-1800}
report_json: 'report.json'
JOB

rc=0
eqcheck --config job.yaml > equiv.log 2>&1 || rc=$?
grep -E "Verdict|Found difference" equiv.log || true
exit $rc
