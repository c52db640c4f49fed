#!/usr/bin/env bash
# Runs one test command and records its result in build/results/<name>
set -u
name=$1
shift
mkdir -p build/results build/logs
log=build/logs/$name.log
if "$@" >"$log" 2>&1; then
  result=PASS
else
  result=FAIL
fi
if grep -qx "$name" dv/known_failures.txt 2>/dev/null; then
  [ "$result" = FAIL ] && result=XFAIL || result=XPASS
fi
echo "$result" >build/results/"$name"
echo "$result $name"
[ "$result" = FAIL ] && tail -n 20 "$log"
exit 0
