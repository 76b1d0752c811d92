#!/usr/bin/env bash
# Run one SymbiYosys proof and fail unless every task passes.
# Usage: scripts/formal.sh BUILD_DIR PROOF.sby
set -euo pipefail

build_dir=$1
proof=$2
name=$(basename "$proof" .sby)
export TMPDIR=/tmp

# Run in a copy of the proof folder, so that relative paths hold
mkdir -p "$build_dir"
work=$(mktemp -d "$build_dir/$name.XXXX")
cp "$(dirname "$proof")"/*.sv "$proof" "$work"/
sed -i "s#^\.\./\.\./#$(pwd)/#" "$work/$name.sby"

echo "formal: $name started"
start=$SECONDS
if (cd "$work" && timeout "${FORMAL_TIMEOUT:-2400}" sby -f "$name.sby" > sby.log 2>&1); then
  echo "formal: $name passed in $((SECONDS - start)) s"
else
  echo "formal: $name FAILED after $((SECONDS - start)) s, see $work/sby.log" >&2
  grep -E "failed assertion|DONE|ERROR" "$work/sby.log" >&2 || true
  exit 1
fi
