#!/usr/bin/env bash
# Usage: equiv_bank.sh WORK_DIR NETLIST STAGES_DIR BANK BUDGET_S THREADS LIBERTY...
# Proves a routed rwz_bank netlist equal to the layout build's RTL with BANK set. Exit 0 alone is a pass:
# the checker ends with 1 on a difference and 2 when it finds no answer within the budget.
# Checks that share the lock file EQUIV_LOCK run one at a time, because one holds about 12 GB.
set -euo pipefail
work=$(realpath -m "$1")
netlist=$(realpath "$2")
stages=$(realpath "$3")
bank=$4
budget=$5
threads=$6
shift 6
root=$(realpath "$(dirname "$0")/..")

# The checker refuses inputs in its working folder and paths through links, so they go one folder below.
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

lib_args=()
lib_list=""
for lib in "$@"; do
  lib_args+=(--lib "$(realpath "$lib")")
  lib_list+="${lib_list:+, }'$(realpath "$lib")'"
done

gatesyn ref --top rwz_bank -G "BANK=$bank" "${lib_args[@]}" --threads "$threads" \
  --findings "$work/in/ref.findings" -o "$work/in/ref.v" -F "$root/rtl/rwz_layout.f"

# An x of the reference may take any value (golden_x: dont_care), as synthesis takes it. The reference
# writes x where the LLC data queue reads its ring at a pointer past the end, which no state after reset
# holds. Under golden_x: free the checker cannot take the stages past that read, and without them it finds
# no relation between the registers.
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'rwz_bank'
verilog_design2_top: 'rwz_bank'
liberty_files: [$lib_list]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk']
hints: ['in/st']
budget_wall_s: $budget
threads: $threads
report_json: 'equiv.json'
log_file: 'equiv.log'
JOB

# Run and summary
# The hints line tells whether the stages guided the proof. Without them a bank is not decided in time.
lock=${EQUIV_LOCK:-$work.lock}
mkdir -p "$(dirname "$lock")"
cd "$work"
rc=0
flock "$lock" eqcheck --config job.yaml || rc=$?
grep -E '^"(verdict|hints)"' equiv.json || echo "equiv_bank.sh: no report in $work/equiv.json"
exit "$rc"
