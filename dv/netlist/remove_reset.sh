#!/usr/bin/env bash
# Writes a copy of a netlist in which the flops named by an instance prefix lose their reset.
set -euo pipefail
if [ $# -ne 3 ]; then
  echo "usage: $0 NETLIST INSTANCE_PREFIX OUTPUT" >&2
  exit 2
fi
netlist=$1
prefix=$2
output=$3

# The reset pin of each matching flop is tied high, so the flop keeps whatever it powers up with.
awk -v prefix="$prefix" '
  index($2, "\\" prefix) == 1 && $1 ~ /^DFFASR/ { inside = 1; found++ }
  inside && /\.RESETN\(/ { sub(/\.RESETN\([^)]*\)/, ".RESETN(1'"'"'b1)"); cut++ }
  inside && /\);/ { inside = 0 }
  { print }
  END {
    if (found == 0 || cut != found) {
      printf "remove_reset: %d flops match %s, %d resets cut\n", found, prefix, cut > "/dev/stderr"
      exit 1
    }
    printf "remove_reset: reset cut from %d flops matching %s\n", cut, prefix > "/dev/stderr"
  }
' "$netlist" >"$output.tmp"
mv "$output.tmp" "$output"
