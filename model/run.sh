#!/bin/sh
# Model-check every Murphi model with rumur

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build="$root/build/model"
limit=300
status=0

mkdir -p "$build"
command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }

# Check one model, expected to pass or to violate one property
check() {
  name=$1
  source=$2
  expect=$3
  log="$build/$name.log"

  # Generate and compile the verifier
  echo "model: $name: generating"
  if ! rumur --quiet --max-errors 10 --value-type int32_t --output "$build/$name.c" "$source" ||
     ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread; then
    echo "model: $name: FAIL (build)"
    status=1
    return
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
  elif [ -z "$expect" ]; then
    if [ "$rc" -ne 0 ] || ! grep -q 'No error found' "$log"; then
      echo "model: $name: FAIL (see $log)"
      grep -m 3 -E 'failed|violated|deadlock|not hit' "$log"
      status=1
    else
      echo "model: $name: pass, $states in ${took}s"
    fi
  elif grep -q "$expect" "$log"; then
    echo "model: $name: pass, fails as expected ($expect) in ${took}s"
  else
    echo "model: $name: FAIL (expected \"$expect\", see $log)"
    status=1
  fi
}

# Make a variant of the lane-set model without the groups of covers named and
# with constants set, each given as NAME=VALUE
variant() {
  name=$1
  covers=$2
  shift 2
  file="$build/$name.m"
  cp "$root/model/lane_set.m" "$file"
  for group in $covers; do
    sed -i "/^-- Covers of $group\$/,/^-- End of the covers of $group\$/d" "$file"
  done
  for setting in "$@"; do
    constant=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$file"
    grep -q "^  $constant: $value;" "$file" || { echo "model: $name: cannot set $constant"; exit 1; }
  done
}

check retry "$root/model/retry.m" ""

variant lane_set_commits "failures rejoin early joint failcommit farreset farresetjob deadstart" COMMITS=true
check lane_set_commits "$build/lane_set_commits.m" ""

variant lane_set_failures "commits rejoin early failcommit farreset farresetjob deadstart" COMMITS=false
check lane_set_failures "$build/lane_set_failures.m" ""

# End 0 with the master bit, so that a collision winner commits at once
variant lane_set_master "commits rejoin joint failcommit farreset farresetjob deadstart" COMMITS=false MASTER_AT_0=true
check lane_set_master "$build/lane_set_master.m" ""

variant lane_set_rejoin "commits failures early joint failcommit farreset farresetjob deadstart" COMMITS=false REJOIN=true MAX_REPAIRS=0 DEPTH=1
check lane_set_rejoin "$build/lane_set_rejoin.m" ""

# A failure while a commit's request is pending, from a hot spare, without
# repairs
variant lane_set_fail_commit "commits rejoin joint failures farreset farresetjob deadstart" COMMITS=false FAIL_IN_COMMIT=true MAX_REPAIRS=0 DEPTH=1
check lane_set_fail_commit "$build/lane_set_fail_commit.m" ""

# One link reset of either end during a commit from a hot or a cold spare
variant lane_set_reset_commits "failures rejoin early joint failcommit deadstart" COMMITS=true MAX_RESETS=1
check lane_set_reset_commits "$build/lane_set_reset_commits.m" ""

# One link reset of either end around a lane failure and its repair
variant lane_set_reset_failures "commits rejoin early failcommit farresetjob deadstart" COMMITS=false MAX_RESETS=1
check lane_set_reset_failures "$build/lane_set_reset_failures.m" ""

# One link reset of either end and a lane that is dead from the reset on,
# dropped once the start bound passes
variant lane_set_reset_dead "commits failures rejoin early joint failcommit farreset farresetjob" COMMITS=false MAX_RESETS=1 DEAD_AT_START=true MAX_REPAIRS=0 DEPTH=1
check lane_set_reset_dead "$build/lane_set_reset_dead.m" ""

# A far end that keeps its lane set at the other end's link reset must
# leave the tables apart
variant lane_set_reset_kept "commits failures rejoin early joint failcommit farreset farresetjob deadstart" COMMITS=true MAX_RESETS=1 FAR_RESET_FORGETS=false
check lane_set_reset_kept "$build/lane_set_reset_kept.m" \
  'invariant "tables agree when no request is pending" failed'

# LSET rows on active lanes only must fail to settle. Its covers are left
# out, because one that is not hit would end the run before the liveness check.
variant lane_set_active_only "commits failures rejoin early joint failcommit farreset farresetjob deadstart" COMMITS=false LSET_ON_HOT=false
check lane_set_active_only "$build/lane_set_active_only.m" \
  'liveness property "requests answered and lanes settled once faults stop" violated'

exit $status
