#!/bin/bash
# Fail when a team tool is missing
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "tools: $tool is missing"
    status=1
  fi
done
exit $status
