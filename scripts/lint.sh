#!/usr/bin/env bash
# Lint one build with Verilator -Wall and slang.
# Usage: scripts/lint.sh TOP[:PARAM=VALUE,PARAM=VALUE]
set -euo pipefail

top=${1%%:*}
params=()
if [[ $1 == *:* ]]; then
  IFS=, read -ra params <<< "${1#*:}"
fi

echo "lint $1"
verilator --lint-only --quiet -Wall rtl/lint_waivers.vlt -f rtl/ldg.f -f rtl/sram_models.f \
  --top-module "$top" "${params[@]/#/-G}"
slang -q -f rtl/ldg.f -f rtl/sram_models.f --top "$top" "${params[@]/#/-G}"
