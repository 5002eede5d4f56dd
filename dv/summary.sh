#!/usr/bin/env bash
# Prints every test's result and fails on a missing result or an unexpected failure.
set -u
results=$1
known=$2
shift 2
passed=0
failed=0
unexpected=0
for name in "$@"; do
  if [ -f "$results/$name.result" ]; then
    result=$(cat "$results/$name.result")
  else
    result="FAIL (no result)"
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
echo "tests: $passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
