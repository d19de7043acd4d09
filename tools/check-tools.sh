#!/usr/bin/env bash
# Tool presence check
#
# The simulator, synthesis and lint tools come with the machine image; a missing one fails.
set -u
status=0
for tool in poppy gatesyn verilator slang; do
  if command -v "$tool" > /dev/null; then
    echo "tools: $tool found at $(command -v "$tool")"
  else
    echo "tools: $tool is missing"
    status=1
  fi
done
exit $status
