#!/bin/sh
# Build and run the 8b/10b self-test and the PHY channel test
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/phy}
mkdir -p "$build"
cd "$root"

echo "building ldg_8b10b_test"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 0 --top-module ldg_8b10b_test \
  -Mdir "$build/obj_8b10b" -o ldg_8b10b_test \
  dv/tb/ldg_tb_8b10b_pkg.sv dv/unit/phy/ldg_8b10b_test.sv > "$build/ldg_8b10b_test.build.log" 2>&1 ||
  { tail -20 "$build/ldg_8b10b_test.build.log"; echo "TEST FAILED: ldg_8b10b_test does not build"; exit 1; }
echo "running ldg_8b10b_test"
"$build/obj_8b10b/ldg_8b10b_test" | tee "$build/ldg_8b10b_test.log"
grep -q "^TEST PASSED" "$build/ldg_8b10b_test.log"

echo "building ldg_phy_test"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -j 0 --top-module ldg_phy_test \
  -Mdir "$build/obj_phy" -o ldg_phy_test \
  -f dv/tb/tb.f -f dv/unit/phy/files.f > "$build/ldg_phy_test.build.log" 2>&1 ||
  { tail -20 "$build/ldg_phy_test.build.log"; echo "TEST FAILED: ldg_phy_test does not build"; exit 1; }
echo "running ldg_phy_test"
"$build/obj_phy/ldg_phy_test" | tee "$build/ldg_phy_test.log"
grep -q "^TEST PASSED" "$build/ldg_phy_test.log"
