#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build the top testbench and run the test list
# =============================================================================

set -u

build="${1:-build/test}"
shift $(( $# > 0 ? 1 : 0 ))
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export HWD_ROOT="${HWD_ROOT:-$root}"
# HWD_TEST_LIST names another test list (for example the small size list).
list="${HWD_TEST_LIST:-$root/dv/tests/tests.txt}"
known="$root/dv/tests/known_issues.txt"
jobs="${HWD_TEST_JOBS:-$(nproc 2>/dev/null || echo 2)}"
[ "$jobs" -ge 1 ] 2>/dev/null || jobs=1
build_jobs="${HWD_BUILD_JOBS:-$jobs}"

# The model is compiled without optimization. Its C++ build dominates the run,
# and at -O2 the compile takes about twelve times as long while the tests run
# only about seven times faster.
opt="${HWD_TEST_OPT:--O0}"

# The testbench ends a hang on its stall watchdog (20,000 cycles without
# progress) or its cycle limit (30,000 cycles by default), either within about
# 90 s of processor time at -O0. The wall-clock limit is a last resort for a
# simulator that stops advancing, and it counts as a failure.
timeout_s="${HWD_TEST_TIMEOUT:-900}"

# HWD_TEST_COVERAGE holds the Verilator coverage options (for example
# --coverage-line --coverage-user). When it is set, every test writes its
# coverage data to cov/NAME.SEED.dat, and cov/stamp names the sources and
# options the data belongs to.
coverage="${HWD_TEST_COVERAGE:-}"

# HWD_TEST_DEFINES holds further Verilator options for the model, usually
# defines (for example +define+HWD_SMALL). They are part of the stamp.
defines="${HWD_TEST_DEFINES:-}"

mkdir -p "$build"
build="$(cd "$build" && pwd)"
start_s="$(date +%s)"

# -----------------------------------------------------------------------------
# Coverage hook
# -----------------------------------------------------------------------------

# The testbench and the macro models are left uninstrumented, except for the
# bound cover modules. The stamp is a hash of every source the model is built
# from, the test list and the options.
source_stamp() {
  (cd "$root" && find dv/tb dv/ref dv/tests -type f | LC_ALL=C sort | xargs sha256sum
   cd "$HWD_ROOT" && find rtl -type f | LC_ALL=C sort | xargs sha256sum
   echo "$coverage"
   echo "$defines") | sha256sum | cut -d' ' -f1
}

# HWD_TEST_STAMP_ONLY=1 prints the stamp the options would give and stops.
if [ "${HWD_TEST_STAMP_ONLY:-0}" = 1 ]; then
  source_stamp
  exit 0
fi

instrument=""
rm -rf "$build/cov"
if [ -n "$coverage" ]; then
  mkdir -p "$build/cov"
  {
    echo '`verilator_config'
    for file in hwd_tb_pkg.sv hwd_tb_axi.sv hwd_tb_host.sv hwd_tb_top.sv 'hwd_tb_tests*.svh'; do
      echo "coverage_off -file \"$root/dv/tb/$file\""
    done
    echo "coverage_off -file \"$HWD_ROOT/rtl/macros/*\""
  } > "$build/coverage.vlt"
  instrument="$coverage $build/coverage.vlt"
  stamp="$(source_stamp)"
fi

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

if ! command -v verilator > /dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module hwd_tb_top -Mdir "$build/obj" -o Vhwd_tb -j "$build_jobs" \
    -CFLAGS "$opt" --output-split 20000 --output-split-cfuncs 2000 \
    --x-assign unique --x-initial unique $defines $instrument \
    -f "$HWD_ROOT/rtl/macros.f" -f "$HWD_ROOT/rtl/hwd_dcoh.f" \
    +incdir+"$root/dv/tb" \
    "$root/dv/tb/hwd_tb_pkg.sv" \
    "$root/dv/tb/hwd_tb_axi.sv" \
    "$root/dv/tb/hwd_tb_host.sv" \
    "$root/dv/tb/hwd_tb_top.sv" \
    "$root/dv/tb/hwd_tb_cover.sv" \
    "$root/dv/ref/hwd_ref.c" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "testbench build failed"
  echo "0 passed, 1 failed"
  exit 1
fi
echo "testbench built in $(( $(date +%s) - start_s )) s"

# -----------------------------------------------------------------------------
# Test list
# -----------------------------------------------------------------------------

# Further arguments select tests of the list by name.
names=()
seeds=()
extra=()
while read -r name seed args; do
  case "$name" in ''|\#*) continue ;; esac
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  names+=("$name")
  seeds+=("$seed")
  extra+=("${args:-}")
done < "$list"

for want in "$@"; do
  if [[ " ${names[*]} " != *" $want "* ]]; then
    echo "test $want is not in the list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

if [ "${#names[@]}" -eq 0 ]; then
  echo "no test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# Each test writes its log and then one result line, so a test that is still
# running or was killed has no result file.
run_one() {
  local i=$1 name=${names[$1]} seed=${seeds[$1]} args=${extra[$1]}
  local log="$build/$name.$seed.log"
  local result="$build/result.$i"
  local t0 rc reason
  t0="$(date +%s)"
  if [ -n "$coverage" ]; then
    args="$args +verilator+coverage+file+$build/cov/$name.$seed.dat"
  fi
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/obj/Vhwd_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -qx "PASS $name" "$log" && ! grep -qE "%Error|%Fatal|^FAIL " "$log"; then
    echo "PASS $(( $(date +%s) - t0 ))" > "$result"
    return
  fi
  reason="$(grep -m1 -E "^FAIL |%Error|REF ERROR|TB ERROR" "$log" || true)"
  if [ "$rc" -eq 124 ]; then
    reason="wall-clock limit of $timeout_s s reached${reason:+, $reason}"
  fi
  [ -z "$reason" ] && reason="exit code $rc, no PASS line"
  echo "FAIL $(( $(date +%s) - t0 )) $reason" > "$result"
}

rm -f "$build"/result.*
for i in "${!names[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$i" &
done
wait

# -----------------------------------------------------------------------------
# Summary, in list order
# -----------------------------------------------------------------------------

passed=0
failed=0
blocking=0

for i in "${!names[@]}"; do
  name=${names[$i]}
  seed=${seeds[$i]}
  if [ -s "$build/result.$i" ]; then
    read -r verdict secs reason < "$build/result.$i"
  else
    verdict=FAIL
    secs=0
    reason="no result recorded"
  fi
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    echo "PASS  $name (seed $seed, $secs s)"
  else
    failed=$((failed + 1))
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "FAIL  $name (seed $seed, $secs s, known issue): $reason"
    else
      blocking=$((blocking + 1))
      echo "FAIL  $name (seed $seed, $secs s): $reason"
    fi
  fi
done

# The stamp is written last, so data of an interrupted run is never taken for
# a finished one.
if [ -n "$coverage" ]; then
  printf '%s\n' "$stamp" "${names[*]}" > "$build/cov/stamp"
fi

echo "top-level build and tests took $(( $(date +%s) - start_s )) s, $jobs tests at a time"
echo "$passed passed, $failed failed"
[ "$blocking" -eq 0 ]
