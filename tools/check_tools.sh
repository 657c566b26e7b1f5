#!/usr/bin/env bash
# every tool the checks call must be present; a missing one fails the run
set -u
status=0
for tool in poppy gatesyn verilator verilator_coverage slang sby yosys yosys-abc yices-smt2 bitwuzla; do
  if command -v "$tool" >/dev/null 2>&1; then
    echo "tool $tool: $(command -v "$tool")"
  else
    echo "tool $tool: missing" >&2
    status=1
  fi
done
exit $status
