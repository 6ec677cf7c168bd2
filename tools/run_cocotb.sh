#!/usr/bin/env bash
set -euo pipefail
build=$1; top=$2; module=$3; flist=$4; seed=${5:-1}
shift $(( $# < 5 ? $# : 5 ))
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
flist=$(cd "$(dirname "$flist")" && pwd)/$(basename "$flist")
rm -f "$build/results.xml"

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$build/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(python3 -m cocotb_tools.config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$root/dv:$root/dv/tests:${PYTHONPATH:-}

cd "$root"
status=0
poppy sim -F "$flist" --top "$top" --timescale 1ns/1ps --seed "$seed" \
  -vpi "$(cocotb-config --lib-name-path vpi icarus)" "$@" > "$build/sim.log" 2>&1 || status=$?
# A failed assertion or run-time error shows only in the simulator's exit status
echo "$status" > "$build/sim.status"
python3 "$root/dv/check_results.py" "$build/results.xml" "$build/sim.log" || status=1
exit $status
