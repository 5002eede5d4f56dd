#!/usr/bin/env bash
# Runs one test command under a time limit and records PASS or FAIL with its log.
set -u
results=$1
name=$2
shift 2
mkdir -p "$results"
log="$results/$name.log"
if timeout "${TEST_TIMEOUT:-1200}" "$@" >"$log" 2>&1; then
  echo PASS >"$results/$name.result"
else
  echo "FAIL (exit $?)" >"$results/$name.result"
fi
tail -n 3 "$log" | sed "s/^/[$name] /"
