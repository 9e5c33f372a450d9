#!/usr/bin/env bash
# ============================================================================
# check.sh : fail unless every tool of the flow is present
# ============================================================================
status=0
for tool in poppy gatesyn verilator slang python3; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
