#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : build and run the tracker and snoop engine unit tests
# =============================================================================
set -u

BUILD=${1:-build/unit}
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)

# A test is named alone or as name:seed, and runs on seed 1 by default.
TRK_TESTS="orders interleave full errors chain chain_rdcurr vb_wait park resend inrange rate reset random:1 random:2 random:3"
SNP_TESTS="basic order slots sdb park8 victim dup backlog rate reset random:1 random:2 random:3"

KNOWN="$ROOT/dv/unit/known_issues.txt"

pass=0
fail=0
blocking=0

# Unit sources: the shared package and common cells from the file list, then
# every file of the unit's folder with its packages first.
sources() {
  local dir=$1
  sed -e "s|\${HWD_ROOT}|$ROOT|g" "$ROOT/rtl/hwd_dcoh.f" |
    grep -E '^\+incdir|/rtl/(pkg|common)/'
  ls "$ROOT/rtl/$dir"/*_pkg.sv 2>/dev/null
  ls "$ROOT/rtl/$dir"/*.sv | grep -v '_pkg\.sv$'
}

build() {
  local unit=$1 dir=$2 top=$3
  local out="$BUILD/$unit"
  mkdir -p "$out"
  sources "$dir" > "$out/files.f"
  verilator --binary --timing --assert -O2 --build-jobs "$(nproc)" -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS -O2 --top-module "$top" -Mdir "$out/obj" -o sim \
    -f "$out/files.f" "$ROOT/dv/unit/$unit/$top.sv" > "$out/build.log" 2>&1
}

run_unit() {
  local unit=$1 dir=$2 top=$3 tests=$4
  if ! build "$unit" "$dir" "$top"; then
    for t in $tests; do
      echo "FAIL $unit $t (build failed, see $BUILD/$unit/build.log)"
      fail=$((fail + 1))
      blocking=$((blocking + 1))
    done
    return
  fi
  for t in $tests; do
    local name=${t%%:*}
    local seed=1
    [ "$name" != "$t" ] && seed=${t#*:}
    local log="$BUILD/$unit/$name.$seed.log"
    timeout 300 "$BUILD/$unit/obj/sim" +TEST="$name" +SEED="$seed" > "$log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -qiE "assertion|%Error|^FAIL" "$log"; then
      echo "PASS $unit $t"
      pass=$((pass + 1))
    else
      fail=$((fail + 1))
      if grep -q "^$unit $name " "$KNOWN" 2>/dev/null; then
        echo "FAIL $unit $t (known issue, rc $rc, see $log)"
      else
        echo "FAIL $unit $t (rc $rc, see $log)"
        blocking=$((blocking + 1))
      fi
    fi
  done
}

run_unit trk trk hwd_trk_slice_tb "$TRK_TESTS"
run_unit snp snp hwd_snoop_eng_tb "$SNP_TESTS"

echo "$pass passed, $fail failed"
[ $blocking -eq 0 ]
