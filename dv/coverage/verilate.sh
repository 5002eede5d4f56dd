#!/usr/bin/env bash
set -eu
top=""
previous=""
for argument in "$@"; do
  if [ "$previous" = --top-module ]; then
    top=$argument
  fi
  previous=$argument
done
if [ -z "$top" ]; then
  echo "coverage: no --top-module in the build command" >&2
  exit 1
fi
here=$(dirname "$0")
exec verilator "$@" +define+COVERAGE_TOP="$top" "$here/coverage_writer.sv" "$here/coverage_writer.cpp"
