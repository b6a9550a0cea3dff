#!/usr/bin/env bash
# Fails unless every tool the checks call is on PATH
missing=0
for tool in verilator verilator_coverage slang verible-verilog-format sby yosys bitwuzla eqy poppy gatesyn laypnr eqcheck; do
  if ! command -v "$tool" > /dev/null; then
    echo "tool check: $tool not found on PATH" >&2
    missing=1
  fi
done
exit "$missing"
