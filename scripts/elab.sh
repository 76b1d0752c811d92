#!/usr/bin/env bash
# Elaborate one build in Yosys and fail on latches, loops or bad nets.
# Usage: scripts/elab.sh BUILD_DIR TOP[:PARAM=VALUE,PARAM=VALUE]
set -euo pipefail

build_dir=$1
spec=$2
top=${spec%%:*}
set --
if [[ $spec == *:* ]]; then
  IFS=, read -ra pairs <<< "${spec#*:}"
  set -- "${pairs[@]}"
fi

sram_dir=${PDK_ROOT:?PDK_ROOT must point at the PDK}/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
export TMPDIR=/tmp

# Read the PDK's macros as black boxes, as synthesis does
macros=()
while read -r model; do
  [ -n "$model" ] || continue
  macro=$sram_dir/$(basename "${model%.sv}").v
  [ -f "$macro" ] || { echo "elab: $macro not found" >&2; exit 1; }
  macros+=("$macro")
done < rtl/sram_models.f

params=()
for param in "$@"; do
  params+=(-G "$param")
done

name=$top${*:+_}$(echo "$*" | tr ' =' '_-')
mkdir -p "$build_dir"
script=$build_dir/$name.ys
cat > "$script" <<YOSYS
read_verilog -lib -DFUNCTIONAL ${macros[*]}
read_slang -D SYNTHESIS -f rtl/ldg.f --top $top ${params[*]}
hierarchy -check -top $top
proc
select -assert-none t:\$dlatch t:\$adlatch t:\$sr t:\$dlatchsr
flatten
check -assert
YOSYS

echo "elab $top $*"
if ! yosys -q -l "$build_dir/$name.log" -s "$script" > /dev/null; then
  echo "elab FAILED: $top $* (see $build_dir/$name.log)" >&2
  exit 1
fi
