#!/usr/bin/env bash
# Usage: alt_sim_cocotb.sh BUILD_DIR TOPLEVEL TEST_MODULE TEST_FILTER PYTHONPATH_EXTRA FILELIST...
# Compiles the file lists with the second simulator and runs the cocotb module in BUILD_DIR.
# Leaves BUILD_DIR/results.xml; this simulator exits 0 even when a test fails, so the caller reads it.
# Exits 1 when the simulator printed an error that the results do not show, such as a failed assertion.
set -euo pipefail
build_dir=$1
toplevel=$2
test_module=$3
test_filter=$4
extra_path=$5
shift 5
mkdir -p "$build_dir"
args=()
for list in "$@"; do
  args+=(-F "$(realpath "$list")")
done
export COCOTB_TEST_MODULES=$test_module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RESULTS_FILE=$build_dir/results.xml
if [ -n "$test_filter" ]; then
  export COCOTB_TEST_FILTER=$test_filter
fi
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$extra_path${PYTHONPATH:+:$PYTHONPATH}
rm -f "$build_dir/results.xml"
cd "$build_dir"
poppy sim "${args[@]}" --top "$toplevel" --timescale 1ns/1ps --stop-after-errors 1 \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" 2>&1 | tee sim_output.log
test -s results.xml

# A failed concurrent assertion prints an ERROR line ([ProcAssertFail]) and, without --stop-after-errors,
# lets the cocotb test pass. The first error now ends the run as it does on Verilator, and a run that
# printed one fails here whatever its results say.
if grep -q '^ERROR: ' sim_output.log; then
  echo "alt_sim_cocotb.sh: $(grep -c '^ERROR: ' sim_output.log) simulator errors, the first:"
  grep -m 1 -A 1 '^ERROR: ' sim_output.log
  exit 1
fi
