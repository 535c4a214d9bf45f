#!/usr/bin/env bash
# the flow tools that lint, elab, test and mutants call must be on the path
set -eu
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
