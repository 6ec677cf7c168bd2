#!/usr/bin/env bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
out=${1:-${BUILD:-/tmp/els_model}}
threads=${MODEL_THREADS:-2}
limit=${MODEL_TIMEOUT:-300}
mkdir -p "$out"
export TMPDIR=/tmp

failures=0

# NAME SOURCE EXPECT [CONSTANT VALUE]
check() {
  local name=$1 src=$2 expect=$3 const=${4:-} value=${5:-}
  local model=$out/$name.m
  if [ -n "$const" ]; then
    sed "s/^\(  $const:\) [a-z0-9]*;/\1 $value;/" "$src" > "$model"
    if ! grep -q "^  $const: $value;" "$model"; then
      echo "model $name: FAIL (constant $const not found)"
      failures=$((failures + 1))
      return
    fi
  else
    cp "$src" "$model"
  fi

  if ! rumur --quiet --threads "$threads" --deadlock-detection stuttering \
      --output "$out/$name.c" "$model" > "$out/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread \
      > "$out/$name.cc.log" 2>&1; then
    echo "model $name: FAIL (does not build, see $out/$name.gen.log)"
    failures=$((failures + 1))
    return
  fi

  local start=$SECONDS rc
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1)
  local what
  what=$(grep -A3 'error trace for the error' "$out/$name.log" | sed -n '2,4p' \
    | sed 's/^[[:space:]]*//' | grep -v '^$' | head -1)
  [ -n "$what" ] || what=$(grep -m1 -o 'liveness property .* violated' "$out/$name.log")

  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAIL (over ${limit} s)"
    failures=$((failures + 1))
  elif [ "$expect" = pass ] && [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "model $name: pass (${states:-no count}, ${took} s)"
  elif [ "$expect" = fail ] && [ "$rc" -ne 0 ] && grep -q 'error(s) found' "$out/$name.log"; then
    echo "model $name: fault found as expected ($what)"
  else
    echo "model $name: FAIL (expected $expect, exit $rc${what:+, $what}), see $out/$name.log"
    failures=$((failures + 1))
  fi
}

# Each model must pass as written, and each fault switch must make it fail,
# so a check that can no longer fire is noticed.
check xip_order "$here/xip_order.m" pass
check xip_order_early_inv "$here/xip_order.m" fail EARLY_INV true
check sched_pipe "$here/sched_pipe.m" pass
check sched_pipe_chain_nodep "$here/sched_pipe.m" fail CHAIN_DEP false
check sched_pipe_enq_nobypass "$here/sched_pipe.m" fail ENQ_BYPASS false
check mnt_slot "$here/mnt_slot.m" pass
check mnt_slot_drain_hold "$here/mnt_slot.m" fail DRAIN_YIELD false
check mnt_slot_block_ignored "$here/mnt_slot.m" fail BLOCK_ELIG false
check mnt_slot_close_ignored "$here/mnt_slot.m" fail CLOSE_DROP false
check mnt_slot_gate_nowait "$here/mnt_slot.m" fail GATE_WAIT false
check mnt_slot_first_open "$here/mnt_slot.m" fail FIRST_STOP false
check mnt_slot_gate_reads "$here/mnt_slot.m" fail GATE_READS false
check mnt_slot_ar_closed "$here/mnt_slot.m" fail AR_OWED false
check mnt_slot_fail_early "$here/mnt_slot.m" fail FAIL_LANDED false

if [ "$failures" -ne 0 ]; then
  echo "models: $failures check(s) failed"
  exit 1
fi
echo "models: every check passed"
