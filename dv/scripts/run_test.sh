#!/usr/bin/env bash
# Runs one test command and records its result in build/results/<name>
set -u
name=$1
shift
mkdir -p build/results build/logs
log=build/logs/$name.log
begin=$SECONDS
if "$@" >"$log" 2>&1; then
  result=PASS
else
  result=FAIL
fi
if grep -qx "$name" dv/known_failures.txt 2>/dev/null; then
  [ "$result" = FAIL ] && result=XFAIL || result=XPASS
fi
echo "$result" >build/results/"$name"
# One write, so lines of tests that run in parallel do not interleave
report="$result $name ($((SECONDS - begin)) s)"
[ "$result" = FAIL ] && report+=$'\n'$(tail -n 20 "$log")
printf '%s\n' "$report"
exit 0
