#!/usr/bin/env bash
# =============================================================================
# check_tools.sh
# Fails when a tool that the checks call is missing
# =============================================================================
set -u
status=0
for tool in poppy gatesyn verilator slang sby yosys; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
