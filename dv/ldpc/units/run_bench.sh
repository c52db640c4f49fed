#!/usr/bin/env bash
# Runs one unit testbench, keeps its output beside it and passes only on its PASS line
set -u
bench=$1
shift
log=$bench.$(printf '%s' "$*" | tr -c 'A-Za-z0-9=+\n' '_').log
"$bench" "$@" | tee "$log"
status=${PIPESTATUS[0]}
[ "$status" -eq 0 ] && grep -qx PASS "$log"
