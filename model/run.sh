#!/bin/sh
# Model-check every Murphi model with rumur

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
limit=300
status=0

mkdir -p "$build"
command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }

for model in "$root"/model/*.m; do
  name=$(basename "$model" .m)
  log="$build/$name.log"

  # Generate and compile the verifier
  echo "model: $name: generating"
  if ! rumur --quiet --value-type int32_t --output "$build/$name.c" "$model" ||
     ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "model: $name: FAIL (build)"
    status=1
    continue
  fi

  # Run it under the time limit
  echo "model: $name: checking (limit ${limit}s)"
  start=$(date +%s)
  timeout "$limit" "$build/$name" >"$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "model: $name: FAIL (not finished in ${limit}s)"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
    echo "model: $name: FAIL (see $log)"
    grep -m 3 -E 'failed|violated|deadlock|not hit' "$log"
    status=1
  else
    echo "model: $name: pass, $states in ${took}s"
  fi
done

# Check that LSET rows on active lanes only fail to settle
name=lane_set_active_only
variant="$build/$name.m"
log="$build/$name.log"
echo "model: $name: generating (expected to fail its liveness property)"
sed 's/LSET_ON_HOT: true;/LSET_ON_HOT: false;/' "$root/model/lane_set.m" >"$variant"
if ! grep -q 'LSET_ON_HOT: false;' "$variant" ||
   ! rumur --quiet --max-errors 10 --value-type int32_t --output "$build/$name.c" "$variant" ||
   ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
  echo "model: $name: FAIL (build)"
  status=1
else
  echo "model: $name: checking (limit ${limit}s)"
  timeout "$limit" "$build/$name" >"$log" 2>&1
  rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "model: $name: FAIL (not finished in ${limit}s)"
    status=1
  elif grep -q 'liveness property "requests answered and lanes settled once faults stop" violated' "$log"; then
    echo "model: $name: pass, liveness violated as expected"
  else
    echo "model: $name: FAIL (liveness not violated, see $log)"
    status=1
  fi
fi

exit $status
