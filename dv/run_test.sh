#!/usr/bin/env bash
# Runs one test command under a time limit and records PASS or FAIL with its log and wall time.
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
start=$(date +%s)
if timeout "${TEST_TIMEOUT:-1200}" "$@" "${coverage[@]}" >"$log" 2>&1; then
  echo PASS >"$results/$name.result"
else
  echo "FAIL (exit $?)" >"$results/$name.result"
fi
echo $(($(date +%s) - start)) >"$results/$name.seconds"
tail -n 3 "$log" | sed "s/^/[$name] /"
