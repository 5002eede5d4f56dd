#!/usr/bin/env bash
# Prints every test's result and fails on a missing result or an unexpected failure.
set -u

# SECONDS FILE
# A test without a time in the results keeps the figure of the previous file.
if [ "${1:-}" = --seconds ]; then
  results=$2
  previous=$3
  shift 3
  echo "# Processor seconds of each test in make test, longest first, written by make test-seconds."
  for name in "$@"; do
    if [ -f "$results/$name.cpu" ]; then
      echo "$name $(cat "$results/$name.cpu")"
    elif [ -f "$previous" ]; then
      awk -v name="$name" '$1 == name { print; exit }' "$previous"
    fi
  done | sort -k2,2nr -s
  exit 0
fi

results=$1
known=$2
shift 2
passed=0
failed=0
unexpected=0
wall=0
processor=0
for name in "$@"; do
  if [ -f "$results/$name.result" ]; then
    result=$(cat "$results/$name.result")
  else
    result="FAIL (no result)"
  fi
  if [ -f "$results/$name.seconds" ] && [ -f "$results/$name.cpu" ]; then
    wall=$((wall + $(cat "$results/$name.seconds")))
    processor=$((processor + $(cat "$results/$name.cpu")))
  fi
  listed=no
  if grep -qx "$name" <(sed 's/[[:space:]]*#.*//' "$known"); then
    listed=yes
  fi
  case "$result" in
    PASS)
      passed=$((passed + 1))
      echo "PASS $name"
      ;;
    *)
      failed=$((failed + 1))
      if [ "$listed" = yes ]; then
        echo "$result $name (known issue)"
      else
        echo "$result $name"
        unexpected=$((unexpected + 1))
      fi
      ;;
  esac
done
if [ $((passed + failed)) -eq 0 ]; then
  echo "no test ran"
  exit 1
fi
echo "summed over the tests: $wall s wall, $processor s processor ($((processor / 60)) core-minutes)"
echo "tests: $passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
