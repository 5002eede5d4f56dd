#!/usr/bin/env bash
# Runs one SymbiYosys task under a time limit and records PASS only when the task reports PASS.
set -u
results=$1
name=$2
sby_file=$3
task=$4
workdir=$5
mkdir -p "$results"
rm -rf "$workdir"
log="$results/$name.log"
start=$(date +%s)
timeout "${FORMAL_TIMEOUT:-480}" sby -f -d "$workdir" "$sby_file" "$task" >"$log" 2>&1
code=$?
seconds=$(($(date +%s) - start))
status=$(awk 'NR == 1 {print $1}' "$workdir/status" 2>/dev/null)
if [ "$code" -eq 124 ]; then
  result="FAIL (time-out after $seconds s)"
elif [ "$code" -eq 0 ] && [ "$status" = PASS ]; then
  result=PASS
else
  result="FAIL (${status:-no status}, exit $code)"
fi
echo "$result" >"$results/$name.result"
echo "$seconds" >"$results/$name.seconds"
grep -E 'summary: |DONE' "$log" | sed "s/^/[$name] /" | tail -n 6
echo "[$name] $result in $seconds s"
