#!/usr/bin/env bash
# Runs one test command under a time limit and records PASS or FAIL with its log and times.
set -u
results=$1
name=$2
shift 2
mkdir -p "$results"
log="$results/$name.log"
coverage=()
if [ -n "${COVERAGE_RUN_DATA:-}" ]; then
  coverage=("+verilator+coverage+file+$COVERAGE_RUN_DATA/$name.dat")
fi
# wall and processor seconds
TIMEFORMAT='%R %U %S'
{ time timeout "${TEST_TIMEOUT:-1200}" "$@" "${coverage[@]}" >"$log" 2>&1; } 2>"$results/$name.time"
status=$?
if [ "$status" -eq 0 ]; then
  echo PASS >"$results/$name.result"
else
  echo "FAIL (exit $status)" >"$results/$name.result"
fi
read -r wall user kernel <"$results/$name.time"
awk -v wall="$wall" 'BEGIN { printf "%.0f\n", wall }' >"$results/$name.seconds"
awk -v user="$user" -v kernel="$kernel" 'BEGIN { printf "%.0f\n", user + kernel }' >"$results/$name.cpu"
tail -n 3 "$log" | sed "s/^/[$name] /"
