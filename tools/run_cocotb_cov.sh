#!/usr/bin/env bash
set -euo pipefail
run=$1; models=$2; top=$3; module=$4; flist=$5; seed=$6
shift 6
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$run" "$models"
run=$(cd "$run" && pwd)
flist=$(cd "$(dirname "$flist")" && pwd)/$(basename "$flist")
rm -f "$run/results.xml" "$run/coverage.dat" "$run/sim.status"

# Every file a list names, nested lists and include folders resolved, and its defines. Two lists
# naming the same files and defines share one model, and a changed file gives a new one.
resolve() {
  local list=$1 dir word path
  dir=$(dirname "$list")
  while read -r word path _; do
    case $word in
      ''|'#'*|'//'*) ;;
      -F) resolve "$(cd "$dir" && realpath "$path")" ;;
      -f) resolve "$(cd "$root" && realpath "$path")" ;;
      +incdir+*) echo "+incdir+$(cd "$dir" && realpath "${word#+incdir+}")" ;;
      +define+*) echo "$word" ;;
      *) (cd "$dir" && realpath "$word") ;;
    esac
  done < "$list"
}

# One model per top and file set, shared by every test that uses them
files=$(resolve "$flist")
sources=$(grep -v '^+' <<< "$files"
  for dir in $(sed -n 's/^+incdir+//p' <<< "$files"); do find "$dir" -type f | sort; done)
key=${top}_$( (echo "$files"; cat $sources) | md5sum | cut -c1-8)
model=$models/$key
libdir=$(cocotb-config --lib-dir)
(
  flock 9
  if [ ! -x "$model/Vtop" ]; then
    rm -rf "$model"
    verilator --cc --exe --build -j "${COV_BUILD_JOBS:-4}" --vpi --public-flat-rw --prefix Vtop \
      -o Vtop --top-module "$top" --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style \
      -F "$flist" -Mdir "$model" \
      -LDFLAGS "-Wl,-rpath,$libdir -L$libdir -lcocotbvpi_verilator" \
      "$(cocotb-config --share)/lib/verilator/verilator.cpp" > "$models/$key.log" 2>&1
  fi
) 9> "$models/$key.lock"

export COCOTB_TEST_MODULES=$module
export COCOTB_TOPLEVEL=$top
export COCOTB_RESULTS_FILE=$run/results.xml
export COCOTB_RANDOM_SEED=$seed
export PYGPI_PYTHON_BIN=$(command -v python3)
export GPI_USERS="$(python3 -m cocotb_tools.config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)"
export PYTHONPATH=$root/dv:$root/dv/tests:${PYTHONPATH:-}

# Every run starts from zero state: with random values the model's ports, reset included, are
# random at time 0 and the checkers judge that first evaluation. The simulator runs cover random starts.
plusargs=(+verilator+seed+$((seed + 1)) +verilator+coverage+file+"$run/coverage.dat" "$@")

cd "$root"
status=0
"$model/Vtop" "${plusargs[@]}" > "$run/sim.log" 2>&1 || status=$?
echo "$status" > "$run/sim.status"
python3 "$root/dv/check_results.py" "$run/results.xml" "$run/sim.log" || status=1
exit $status
