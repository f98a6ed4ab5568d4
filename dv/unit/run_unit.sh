#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : build and run the tracker, snoop and fill queue unit tests
# =============================================================================
set -u

BUILD=${1:-build/unit}
ROOT=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$BUILD"
BUILD=$(cd "$BUILD" && pwd)

# HWD_JOBS caps the parallel builds and runs on a shared machine.
JOBS=${HWD_JOBS:-$(nproc)}
TEST_TIMEOUT=${HWD_TEST_TIMEOUT:-300}
BUILD_TIMEOUT=${HWD_BUILD_TIMEOUT:-1800}

# A test is named alone or as name:seed, and runs on seed 1 by default.
TRK_TESTS="orders interleave full errors chain chain_rdcurr vb_wait park resend resend16 own_read park_status write_go_i park_direct inrange rate fair reset resend_raise op_displace displace_bound random:1 random:2 random:3"
SNP_TESTS="basic order slots sdb sdb_slot park8 park_answer victim dup dup_hold backlog rate reset random:1 random:2 random:3"
DATA_TESTS="drain_one drain_two host_only storm random:1 random:2"

UNITS="trk snp data"
declare -A DIR=([trk]=trk [snp]=snp [data]=data)
declare -A TOP=([trk]=hwd_trk_slice_tb [snp]=hwd_snoop_eng_tb [data]=hwd_fill_queue_tb)
declare -A TESTS=([trk]="$TRK_TESTS" [snp]="$SNP_TESTS" [data]="$DATA_TESTS")

KNOWN="$ROOT/dv/unit/known_issues.txt"

# ============================================================================
# Build
# ============================================================================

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
  local unit=$1 jobs=$2
  local out="$BUILD/$unit"
  rm -rf "$out"
  mkdir -p "$out"
  sources "${DIR[$unit]}" > "$out/files.f"
  timeout "$BUILD_TIMEOUT" \
    verilator --binary --timing --assert -O2 --build-jobs "$jobs" -Wno-fatal -Wno-lint -Wno-style \
      -CFLAGS -O2 --top-module "${TOP[$unit]}" -Mdir "$out/obj" -o sim \
      -f "$out/files.f" "$ROOT/dv/unit/$unit/${TOP[$unit]}.sv" > "$out/build.log" 2>&1
  echo $? > "$out/build.rc"
}

# every unit at once, the jobs shared between them
unit_count=$(echo $UNITS | wc -w)
build_jobs=$(( JOBS / unit_count ))
[ "$build_jobs" -lt 1 ] && build_jobs=1
for unit in $UNITS; do
  build "$unit" "$build_jobs" &
done
wait

# ============================================================================
# Run
# ============================================================================

# One test: its log and a one-line verdict in a file of its own, so that the
# parallel runs never share an output.
run_test() {
  local unit=$1 test=$2
  local name=${test%%:*}
  local seed=1
  [ "$name" != "$test" ] && seed=${test#*:}
  local log="$BUILD/$unit/$name.$seed.log"
  local verdict="$BUILD/$unit/$name.$seed.verdict"
  local why

  if [ "$(cat "$BUILD/$unit/build.rc" 2>/dev/null)" != 0 ] || [ ! -x "$BUILD/$unit/obj/sim" ]; then
    why="build failed, see $BUILD/$unit/build.log"
  else
    timeout "$TEST_TIMEOUT" "$BUILD/$unit/obj/sim" +TEST="$name" +SEED="$seed" > "$log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -qiE "assertion|%Error|^FAIL" "$log"; then
      echo "PASS $unit $test" > "$verdict"
      return
    elif [ $rc -eq 124 ]; then
      why="timed out after $TEST_TIMEOUT s, see $log"
    else
      why="rc $rc, see $log"
    fi
  fi

  if grep -q "^$unit $name " "$KNOWN" 2>/dev/null; then
    echo "FAIL $unit $test (known issue, $why)" > "$verdict"
  else
    echo "FAIL $unit $test ($why)" > "$verdict"
  fi
}

running=0
for unit in $UNITS; do
  for t in ${TESTS[$unit]}; do
    if [ "$running" -ge "$JOBS" ]; then
      wait -n
      running=$((running - 1))
    fi
    run_test "$unit" "$t" &
    running=$((running + 1))
  done
done
wait

# ============================================================================
# Summary
# ============================================================================

pass=0
fail=0
blocking=0
for unit in $UNITS; do
  for t in ${TESTS[$unit]}; do
    name=${t%%:*}
    seed=1
    [ "$name" != "$t" ] && seed=${t#*:}
    verdict="$BUILD/$unit/$name.$seed.verdict"
    if [ ! -s "$verdict" ]; then
      line="FAIL $unit $t (no verdict written)"
    else
      line=$(cat "$verdict")
    fi
    echo "$line"
    case "$line" in
      PASS*) pass=$((pass + 1)) ;;
      *"(known issue,"*) fail=$((fail + 1)) ;;
      *) fail=$((fail + 1)); blocking=$((blocking + 1)) ;;
    esac
  done
done

echo "$pass passed, $fail failed"
[ $blocking -eq 0 ]
