#!/usr/bin/env bash
# =============================================================================
# cocotb_poppy.sh : run one cocotb test module on the Poppy simulator
# =============================================================================
# usage: cocotb_poppy.sh BUILD_DIR TOPLEVEL TEST_MODULE PYTHONPATH FILELIST [simulator args...]
# Exits non-zero when the simulator fails or any test in results.xml fails.
set -euo pipefail

build_dir=$1; toplevel=$2; test_module=$3; pypath=$4; filelist=$5
shift 5

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)
python_bin=$(python3 -c 'import sys; print(sys.executable)')

export COCOTB_TEST_MODULES=$test_module
export COCOTB_TOPLEVEL=$toplevel
export COCOTB_RESULTS_FILE=$build_dir/results.xml
export PYGPI_PYTHON_BIN=$python_bin
export GPI_USERS="$(cocotb-config --libpython);$("$python_bin" -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$pypath${PYTHONPATH:+:$PYTHONPATH}

rm -f "$build_dir/results.xml"
cd "$root"
set +e
poppy sim -f "$filelist" --top "$toplevel" --timescale 1ns/1ps \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" "$@" \
  > "$build_dir/sim.log" 2>&1
rc=$?
set -e
tail -n 40 "$build_dir/sim.log"
python3 "$root/scripts/check_results.py" "$build_dir/results.xml" || rc=1
exit $rc
