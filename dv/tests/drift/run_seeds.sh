#!/usr/bin/env bash
# Run drift tests at other seeds, two at a time, each seed in its own build folder.
# usage: run_seeds.sh [-j JOBS] NAME:SEED ...   (results in build/seeds/sSEED/test/NAME)
set -uo pipefail
jobs=2
if [ "${1:-}" = "-j" ]; then jobs=$2; shift 2; fi
root=$(cd "$(dirname "$0")/../../.." && pwd)

printf '%s\n' "$@" | xargs -P "$jobs" -I{} sh -c \
  'name=${1%%:*}; seed=${1##*:}; make -C "$2" --no-print-directory "test-$name" SEED="$seed" \
     BUILD="$2/build/seeds/s$seed" | sed "s/^== /== s$seed /"' _ {} "$root"
