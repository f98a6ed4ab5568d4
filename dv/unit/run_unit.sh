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
TRK_TESTS="orders interleave full errors chain chain_rdcurr vb_wait park resend resend16 own_read park_status write_go_i park_direct inrange rate fair reset resend_raise op_displace displace_bound random:1 random:2 random:3 rdcurr_lookup rdcurr_held"
SNP_TESTS="basic order slots sdb sdb_slot park8 park_answer victim dup dup_hold backlog rate reset random:1 random:2 random:3"
DATA_TESTS="drain_one drain_two drain_next host_only storm random:1 random:2"

UNITS="trk snp data"
declare -A DIR=([trk]=trk [snp]=snp [data]=data)
declare -A TOP=([trk]=hwd_trk_slice_tb [snp]=hwd_snoop_eng_tb [data]=hwd_fill_queue_tb)
declare -A TESTS=([trk]="$TRK_TESTS" [snp]="$SNP_TESTS" [data]="$DATA_TESTS")

KNOWN="$ROOT/dv/unit/known_issues.txt"

# ============================================================================
# Known issues
# ============================================================================

# A line holds the unit, the test name and its seed, then in double quotes
# the text of every ERROR line the test gives, in log order, and then the
# reason. An entry must name a test and seed that is run here.
declare -A EXPECT=()
known_errors=0
quoted='"[^"]+"'
if [ ! -f "$KNOWN" ]; then
  echo "$KNOWN not found"
  known_errors=1
else
  n=0
  while IFS= read -r line || [ -n "$line" ]; do
    n=$((n + 1))
    case "$line" in ''|\#*) continue ;; esac
    if [[ ! "$line" =~ ^([a-z]+)[[:space:]]+([A-Za-z0-9_]+)[[:space:]]+([0-9]+)(([[:space:]]+$quoted)+)[[:space:]]+[^[:space:]\"] ]]; then
      echo "known_issues.txt line $n not understood: $line"
      known_errors=$((known_errors + 1))
      continue
    fi
    unit=${BASH_REMATCH[1]}
    name=${BASH_REMATCH[2]}
    seed=${BASH_REMATCH[3]}
    texts=${BASH_REMATCH[4]}
    key="$unit $name $seed"
    run=$name
    [ "$seed" != 1 ] && run="$name:$seed"
    if [ -n "${EXPECT[$key]+set}" ]; then
      echo "known_issues.txt line $n lists $key a second time"
      known_errors=$((known_errors + 1))
    elif [[ " ${TESTS[$unit]-} " != *" $run "* && " ${TESTS[$unit]-} " != *" $name:$seed "* ]]; then
      echo "known_issues.txt line $n names $key, which is not run"
      known_errors=$((known_errors + 1))
    fi

    # texts joined by the unit separator character
    want=""
    while [[ "$texts" =~ ^[[:space:]]*\"([^\"]+)\"(.*)$ ]]; do
      want+="${want:+$'\037'}${BASH_REMATCH[1]}"
      texts=${BASH_REMATCH[2]}
    done
    EXPECT[$key]=$want
  done < "$KNOWN"
fi
if [ "$known_errors" -ne 0 ]; then
  echo "0 passed, $known_errors failed"
  exit 1
fi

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

# A known issue matches when the log holds the listed ERROR lines and no
# other, then the test's own FAIL line counting them.
known_departure() {
  local unit=$1 name=$2 seed=$3 want=$4 log=$5
  PREFIX="FAIL $unit $name seed $seed errors " WANT="$want" awk '
    BEGIN { n = split(ENVIRON["WANT"], want, "\037") }
    function depart(text) { if (bad == "") bad = text }
    !failed && /^\[[0-9]+\] ERROR / {
      text = $0; sub(/^\[[0-9]+\] ERROR /, "", text)
      got[++errors] = text; line[errors] = $0
      next
    }
    /^FAIL / && !failed { failed = 1; fail = $0; next }
    /^PASS/ || /^FAIL / || /^\[[0-9]+\] ERROR / || tolower($0) ~ /assertion|%error|%fatal/ { depart($0) }
    END {
      if (bad != "") { print bad; exit }
      for (i = 1; i <= (errors > n ? errors : n); i++) {
        if (i > errors) { print "no ERROR line \"" want[i] "\""; exit }
        if (i > n || got[i] != want[i]) { print line[i]; exit }
      }
      if (fail != ENVIRON["PREFIX"] n) print (failed ? fail : "no FAIL line")
    }' "$log"
}

# One test: its log and a one-line verdict in a file of its own, so that the
# parallel runs never share an output.
run_test() {
  local unit=$1 test=$2
  local name=${test%%:*}
  local seed=1
  [ "$name" != "$test" ] && seed=${test#*:}
  local log="$BUILD/$unit/$name.$seed.log"
  local verdict="$BUILD/$unit/$name.$seed.verdict"
  local want=${EXPECT[$unit $name $seed]-}
  local why departure

  if [ "$(cat "$BUILD/$unit/build.rc" 2>/dev/null)" != 0 ] || [ ! -x "$BUILD/$unit/obj/sim" ]; then
    why="build failed, see $BUILD/$unit/build.log"
  else
    timeout "$TEST_TIMEOUT" "$BUILD/$unit/obj/sim" +TEST="$name" +SEED="$seed" > "$log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && grep -q "^PASS" "$log" && ! grep -qiE "assertion|%Error|^FAIL" "$log"; then
      if [ -n "$want" ]; then
        echo "FAIL $unit $test (passed, so its line must be removed from dv/unit/known_issues.txt)" > "$verdict"
      else
        echo "PASS $unit $test" > "$verdict"
      fi
      return
    elif [ $rc -eq 124 ]; then
      why="timed out after $TEST_TIMEOUT s, see $log"
    elif [ -n "$want" ] && [ $rc -eq 0 ]; then
      departure=$(known_departure "$unit" "$name" "$seed" "$want" "$log" | head -n 1)
      if [ -z "$departure" ]; then
        echo "FAIL $unit $test (known issue, $want)" > "$verdict"
        return
      fi
      why="not the known issue \"$want\": $departure, see $log"
    else
      why="rc $rc, see $log"
    fi
  fi

  echo "FAIL $unit $test ($why)" > "$verdict"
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
