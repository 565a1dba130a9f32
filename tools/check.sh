#!/usr/bin/env bash
# the simulator and synthesizer come with the machine image; fail early if either is missing
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
