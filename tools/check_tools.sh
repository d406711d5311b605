#!/usr/bin/env bash
# fails when a tool that the make include calls is missing
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
  echo "$tool: $("$tool" --version 2>&1 | head -n 1)"
done
