#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build the top testbench and run the test list
# =============================================================================

set -u

build="${1:-build/test}"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export HWD_ROOT="${HWD_ROOT:-$root}"
list="$root/dv/tests/tests.txt"
known="$root/dv/tests/known_issues.txt"
jobs="$(nproc 2>/dev/null || echo 2)"
timeout_s="${HWD_TEST_TIMEOUT:-600}"

mkdir -p "$build"
build="$(cd "$build" && pwd)"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

if ! command -v verilator > /dev/null; then
  echo "verilator not found"
  echo "0 passed, 1 failed"
  exit 1
fi

if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --top-module hwd_tb_top -Mdir "$build/obj" -o Vhwd_tb -j "$jobs" \
    -CFLAGS -O2 --output-split 20000 --output-split-cfuncs 2000 \
    --x-assign unique --x-initial unique \
    -f "$root/rtl/macros.f" -f "$root/rtl/hwd_dcoh.f" \
    +incdir+"$root/dv/tb" \
    "$root/dv/tb/hwd_tb_pkg.sv" \
    "$root/dv/tb/hwd_tb_axi.sv" \
    "$root/dv/tb/hwd_tb_host.sv" \
    "$root/dv/tb/hwd_tb_top.sv" \
    "$root/dv/ref/hwd_ref.c" > "$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "testbench build failed"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

passed=0
failed=0
blocking=0

while read -r name seed args; do
  case "$name" in ''|\#*) continue ;; esac
  log="$build/$name.$seed.log"
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/obj/Vhwd_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -qx "PASS $name" "$log" && ! grep -qE "%Error|%Fatal|^FAIL " "$log"; then
    passed=$((passed + 1))
    echo "PASS  $name (seed $seed)"
  else
    failed=$((failed + 1))
    reason="$(grep -m1 -E "^FAIL |%Error|REF ERROR|TB ERROR" "$log" || true)"
    [ -z "$reason" ] && reason="exit code $rc, no PASS line"
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "FAIL  $name (seed $seed, known issue): $reason"
    else
      blocking=$((blocking + 1))
      echo "FAIL  $name (seed $seed): $reason"
    fi
  fi
done < "$list"

echo "$passed passed, $failed failed"
[ "$blocking" -eq 0 ]
