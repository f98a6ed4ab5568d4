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
# Test list
# -----------------------------------------------------------------------------

# Further arguments select tests of the list by name.
names=()
seeds=()
extra=()
declare -A listed=()
while read -r name seed args; do
  case "$name" in ''|\#*) continue ;; esac
  listed["$name $seed"]=1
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
# Known issues
# -----------------------------------------------------------------------------

# A line holds the test name and its seed, then in double quotes the text of
# every TB ERROR line the run gives, in log order, and then the reason. A run
# that fails without a TB ERROR line is listed by the text of its FAIL line.
# The entries belong to the product size list, so an entry absent from it
# fails the run, while a run of another list (HWD_TEST_LIST) leaves unused
# the entries it does not hold.
declare -A expect=()
known_errors=0
default_list=0
[ "$(realpath "$list")" = "$(realpath "$root/dv/tests/tests.txt")" ] && default_list=1
quoted='"[^"]+"'
if [ ! -f "$known" ]; then
  echo "$known not found"
  known_errors=1
else
  n=0
  while IFS= read -r line || [ -n "$line" ]; do
    n=$((n + 1))
    case "$line" in ''|\#*) continue ;; esac
    if [[ ! "$line" =~ ^([A-Za-z0-9_]+)[[:space:]]+([0-9]+)(([[:space:]]+$quoted)+)[[:space:]]+[^[:space:]\"] ]]; then
      echo "known_issues.txt line $n not understood: $line"
      known_errors=$((known_errors + 1))
      continue
    fi
    key="${BASH_REMATCH[1]} ${BASH_REMATCH[2]}"
    texts="${BASH_REMATCH[3]}"
    if [ -n "${expect[$key]+set}" ]; then
      echo "known_issues.txt line $n lists $key a second time"
      known_errors=$((known_errors + 1))
    elif [ -z "${listed[$key]+set}" ] && [ "$default_list" = 1 ]; then
      echo "known_issues.txt line $n names $key, which is not in the test list"
      known_errors=$((known_errors + 1))
    fi

    # texts joined by the unit separator character
    want=""
    while [[ "$texts" =~ ^[[:space:]]*\"([^\"]+)\"(.*)$ ]]; do
      want+="${want:+$'\037'}${BASH_REMATCH[1]}"
      texts="${BASH_REMATCH[2]}"
    done
    expect[$key]="$want"
  done < "$known"
fi
if [ "$known_errors" -ne 0 ]; then
  echo "0 passed, $known_errors failed"
  exit 1
fi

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
# Run
# -----------------------------------------------------------------------------

# A known issue matches when the log fails in exactly the listed way: the
# listed TB ERROR lines and no other, one FAIL line carrying the first of
# them, and after it only the end of the testbench's own $fatal. Any other
# failure line, a reference model error or an assertion is a departure. The
# testbench prints only its first 20 TB ERROR lines, so a log that holds 20
# may hide further errors and never matches.
known_departure() {
  local log=$1 rc=$2 name=$3 want=$4
  if [ "$rc" -eq 124 ]; then
    echo "wall-clock limit of $timeout_s s reached"
    return
  fi
  NAME="$name" WANT="$want" awk '
    BEGIN { n = split(ENVIRON["WANT"], want, "\037") }
    function depart(text) { if (bad == "") bad = text }
    !failed && / TB ERROR: / {
      text = $0; sub(/^\[[0-9]+\] TB ERROR: /, "", text)
      got[++errors] = text; line[errors] = $0
      next
    }
    /^FAIL / && !failed { failed = 1; fail = $0; next }
    failed && /%Fatal: .*hwd_tb_top\.sv:[0-9]+: .*: test failed$/ && !fatal { fatal = 1; next }
    fatal && /^%Error: .*hwd_tb_top\.sv:[0-9]+: Verilog \$stop$/ && !stop { stop = 1; next }
    stop && /^Aborting\.\.\.$/ { next }
    /%Error|%Fatal|REF ERROR|REF FATAL|TB ERROR|^FAIL |^PASS / { depart($0) }
    END {
      if (bad != "") { print bad; exit }
      if (errors >= 20) { print errors " TB ERROR lines, the most the testbench prints"; exit }
      if (!failed) { print "no FAIL line"; exit }
      if (fail != "FAIL " ENVIRON["NAME"] ": " want[1]) { print fail; exit }
      if (errors > 0 || n > 1)
        for (i = 1; i <= (errors > n ? errors : n); i++) {
          if (i > errors) { print "no TB ERROR line \"" want[i] "\""; exit }
          if (i > n) { print line[i]; exit }
          if (got[i] != want[i]) { print line[i]; exit }
        }
      if (!stop) print "no end by the testbench $fatal"
    }' "$log"
  [ "$rc" -ne 1 ] && echo "exit code $rc"
}

# Each test writes its log and then one result line, so a test that is still
# running or was killed has no result file.
run_one() {
  local i=$1 name=${names[$1]} seed=${seeds[$1]} args=${extra[$1]}
  local log="$build/$name.$seed.log"
  local result="$build/result.$i"
  local want="${expect[$name $seed]-}"
  local t0 rc reason departure
  t0="$(date +%s)"
  if [ -n "$coverage" ]; then
    args="$args +verilator+coverage+file+$build/cov/$name.$seed.dat"
  fi
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/obj/Vhwd_tb" +TEST="$name" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1
  rc=$?
  if [ "$rc" -eq 0 ] && grep -qx "PASS $name" "$log" && ! grep -qE "%Error|%Fatal|^FAIL " "$log"; then
    if [ -n "$want" ]; then
      echo "FAIL $(( $(date +%s) - t0 )) passed, so its line must be removed from" \
           "dv/tests/known_issues.txt" > "$result"
    else
      echo "PASS $(( $(date +%s) - t0 ))" > "$result"
    fi
    return
  fi

  if [ -n "$want" ]; then
    departure="$(known_departure "$log" "$rc" "$name" "$want" | head -n 1)"
    if [ -z "$departure" ]; then
      echo "KNOWN $(( $(date +%s) - t0 )) ${want%%$'\037'*}" > "$result"
    else
      echo "FAIL $(( $(date +%s) - t0 )) not as listed in dv/tests/known_issues.txt: $departure" > "$result"
    fi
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
known_runs=()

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
  case "$verdict" in
    PASS)
      passed=$((passed + 1))
      echo "PASS  $name (seed $seed, $secs s)" ;;
    KNOWN)
      failed=$((failed + 1))
      known_runs+=("$name $seed")
      echo "FAIL  $name (seed $seed, $secs s, known issue): $reason" ;;
    *)
      failed=$((failed + 1))
      blocking=$((blocking + 1))
      echo "FAIL  $name (seed $seed, $secs s): $reason" ;;
  esac
done

# The stamp is written last, so data of an interrupted run is never taken for
# a finished one.
if [ -n "$coverage" ]; then
  printf '%s\n' "${known_runs[@]}" > "$build/cov/known_issues"
  printf '%s\n' "$stamp" "${names[*]}" > "$build/cov/stamp"
fi

echo "top-level build and tests took $(( $(date +%s) - start_s )) s, $jobs tests at a time"
echo "$passed passed, $failed failed"
[ "$blocking" -eq 0 ]
