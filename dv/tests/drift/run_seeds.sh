#!/usr/bin/env bash
set -uo pipefail
jobs=2
if [ "${1:-}" = "-j" ]; then jobs=$2; shift 2; fi
root=$(cd "$(dirname "$0")/../../.." && pwd)

printf '%s\n' "$@" | xargs -P "$jobs" -I{} sh -c \
  'name=${1%%:*}; seed=${1##*:}; make -C "$2" --no-print-directory "test-$name" SEED="$seed" \
     BUILD="$2/build/seeds/s$seed" | sed "s/^== /== s$seed /"' _ {} "$root"
