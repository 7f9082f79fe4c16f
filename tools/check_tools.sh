#!/usr/bin/env bash
# Fails when a flow tool that the make targets call is missing.
set -u
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" > /dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
