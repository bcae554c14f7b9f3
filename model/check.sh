#!/bin/sh
bin=$1
limit=$2
log=$bin.log

start=$(date +%s)
timeout "$limit" "$bin" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -n 1)
name=$(basename "$bin")

if [ "$status" -eq 124 ]; then
  echo "TIMEOUT $name: no verdict after ${seconds} s"
  exit 1
fi
if [ "$status" -eq 0 ] && [ "${states:-0}" -gt 0 ] && grep -q 'No error found' "$log"; then
  echo "PASS $name: ${states} states, ${seconds} s"
  exit 0
fi
first=$(sed -n '/error trace for the error:/{n;n;p;q;}' "$log" | sed 's/^[[:space:]]*//')
[ -n "$first" ] || first=$(grep -m 1 'not hit' "$log" | sed 's/^[[:space:]]*//')
[ -n "$first" ] || first=$(grep -m 1 -i -E 'failed|deadlock|error' "$log" | sed 's/^[[:space:]]*//')
echo "FAIL $name: ${states:-?} states, ${seconds} s: ${first}"
exit 1
