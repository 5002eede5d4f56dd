#!/usr/bin/env bash
# Prints every test's result and fails on a missing result or on any failure other than the one
# that the test's entry in the known-failures list names.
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
known_tool="$(dirname "$0")/known.py"
if ! "$known_tool" "$known" >/dev/null; then
  "$known_tool" "$known"
  echo "the known-failures list does not parse"
  exit 1
fi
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
  case "$result" in
    PASS)
      passed=$((passed + 1))
      echo "PASS $name"
      ;;
    *)
      failed=$((failed + 1))
      if "$known_tool" "$known" "$name" "$result"; then
        echo "$result $name (known issue)"
      else
        expected=$("$known_tool" "$known" | awk -F '\t' -v name="$name" '$1 == name { print $2 }')
        echo "$result $name${expected:+ (not its listed failure, $expected)}"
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
