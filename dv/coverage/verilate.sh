#!/usr/bin/env bash
set -eu
top=""
previous=""
arguments=()
for argument in "$@"; do
  if [ "$previous" = --top-module ]; then
    top=$argument
  fi

  # The generated slow code (constructors and the coverage tables) takes most of the compile
  # time at -O2 and runs once, so the optimization level moves from -CFLAGS to the fast code.
  if [ "$previous" = -CFLAGS ]; then
    argument=$(echo " $argument " | sed -E 's/ -O[0-3s]( -O[0-3s])*/ /g; s/^ +//; s/ +$//')
  fi
  arguments+=("$argument")
  previous=$argument
done
if [ -z "$top" ]; then
  echo "coverage: no --top-module in the build command" >&2
  exit 1
fi
here=$(dirname "$0")

# Generated functions are split at 1,000 statements. Unsplit, the top level's sequential block is
# one function of some 11,000 lines, and the top-level build took 16.5 processor-minutes, not 5.5.
exec verilator "${arguments[@]}" --output-split-cfuncs 1000 -MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2" \
  +define+COVERAGE_TOP="$top" "$here/coverage_writer.sv" "$here/coverage_writer.cpp"
