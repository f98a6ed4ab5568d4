#!/usr/bin/env bash
# =============================================================================
# run.sh : plant each mutant in a copy of the RTL and run its test
# =============================================================================
set -u

usage() {
  echo "usage: run.sh [--ci] BUILD [ID ...]" >&2
  exit 1
}

ci=0
if [ "${1:-}" = --ci ]; then
  ci=1
  shift
fi
[ $# -ge 1 ] || usage
build=$1
shift

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
table=$here/mutants.tsv
waivers=$here/waivers.tsv
ci_units=$here/ci_units.txt
jobs=${HWD_MUTANT_JOBS:-$(nproc)}
timeout_s=${HWD_MUTANT_TIMEOUT:-900}
start_all=$(date +%s)

mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "mutants: $*" >&2
  exit 1
}

for tool in verilator python3 make timeout cmp; do
  command -v "$tool" > /dev/null || fail "required tool $tool is not installed"
done

# =============================================================================
# Table, waivers and selection
# =============================================================================

[ -f "$table" ] || fail "no mutant table"
rows=$(grep -v '^#' "$table" | tail -n +2 | grep -v '^$')
[ -n "$rows" ] || fail "the mutant table has no rows"
bad=$(echo "$rows" | awk -F'\t' 'NF != 7 || $1 !~ /^m[0-9]+$/ ||
  $7 !~ /^(top|trk|snp):[a-z0-9_]+:[0-9]+$/ { print $1 }')
[ -z "$bad" ] || fail "malformed table rows: $bad"

# A waived row may survive. Every waiver names a row and gives a reason, and
# no more than two rows are waived.
declare -A waived=()
if [ -f "$waivers" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in '' | \#*) continue ;; esac
    [ -n "${reason// /}" ] || fail "waiver $id gives no reason"
    echo "$rows" | cut -f1 | grep -qx "$id" || fail "waiver $id names no row"
    waived[$id]=$reason
  done < "$waivers"
fi
[ ${#waived[@]} -le 2 ] || fail "${#waived[@]} rows are waived, at most 2 may be"

if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
elif [ $ci -eq 1 ]; then
  [ -f "$ci_units" ] || fail "no list of units in CI"
  units=" $(grep -v '^#' "$ci_units" | tr -s ' \n' ' ') "
  rows=$(echo "$rows" | awk -F'\t' -v units="$units" 'index(units, " " $6 " ")')
fi
[ -n "$rows" ] || fail "no mutant rows selected"

# =============================================================================
# Source snapshot
# =============================================================================

# Every run works on one snapshot of the tree. Verilator is given relative
# file names from inside each source copy, so the C++ of a mutant differs
# from the baseline only where the RTL does, and copies build side by side.
src=$build/src
rm -rf "$src"
mkdir -p "$src"
cp -r "$root/rtl" "$root/dv" "$src/"
ref_c=$src/dv/ref/hwd_ref.c

# =============================================================================
# Builds
# =============================================================================

# The flags follow the project's own test runners, except that the C++ is
# compiled without optimization. A model then builds in a seventh of the CPU
# time, and the tests named in the table still run in seconds.
verilate() {
  local copy=$1 tb=$2 out=$3
  local files
  if [ "$tb" = top ]; then
    (cd "$copy" && HWD_ROOT=. verilator --cc --exe --main --timing --assert \
      -Wno-fatal -Wno-lint -Wno-style \
      --top-module hwd_tb_top -Mdir "$out" -o sim \
      -CFLAGS -O0 --output-split 20000 --output-split-cfuncs 2000 \
      --x-assign unique --x-initial unique \
      -f rtl/macros.f -f rtl/hwd_dcoh.f +incdir+dv/tb \
      dv/tb/hwd_tb_pkg.sv dv/tb/hwd_tb_axi.sv dv/tb/hwd_tb_host.sv \
      dv/tb/hwd_tb_top.sv "$ref_c")
  else
    files=$(cd "$copy" && {
      grep -E '^\+incdir|/rtl/(pkg|common)/' rtl/hwd_dcoh.f |
        sed -e 's|\${HWD_ROOT}/||'
      ls rtl/"$tb"/*_pkg.sv 2> /dev/null
      ls rtl/"$tb"/*.sv | grep -v '_pkg\.sv$'
    })
    # shellcheck disable=SC2086
    (cd "$copy" && verilator --cc --exe --main --timing --assert -O2 \
      -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 \
      --top-module "$(top_of "$tb")" -Mdir "$out" -o sim \
      $files dv/unit/"$tb"/"$(top_of "$tb")".sv)
  fi
}

top_of() {
  if [ "$1" = top ]; then
    echo hwd_tb_top
  else
    basename "$src/dv/unit/$1"/hwd_*_tb.sv .sv
  fi
}

# A model is verilated into a scratch folder, and only the files that differ
# from the reference build replace their copies. Make then compiles just
# those, which cuts a mutant build from minutes to seconds.
finish_model() {
  local tb=$1 out=$2 from=$3
  local file
  if [ -n "$from" ]; then
    rm -rf "$out"
    cp -a "$from" "$out"
  fi
  mkdir -p "$out"
  for file in "$out.new"/*; do
    cmp -s "$file" "$out/$(basename "$file")" || cp "$file" "$out/"
  done
  rm -rf "$out.new"
  make -C "$out" -f "V$(top_of "$tb").mk" -j "$jobs" \
    OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
}

# wait for a baseline step and give its outcome
await() {
  while [ ! -f "$1" ]; do
    sleep 2
  done
  cat "$1"
}

# =============================================================================
# Test run
# =============================================================================

# A test passes on the same terms as in the project's own runners. A failure
# counts as a kill only when the testbench, an assertion or the cycle
# watchdog reports it. A wall-clock timeout or a crash without a message
# decides nothing.
run_test() {
  local model=$1 test=$2 log=$3
  local tb name seed args rc
  IFS=: read -r tb name seed <<< "$test"
  args=""
  if [ "$tb" = top ]; then
    args=$(awk -v n="$name" -v s="$seed" \
      '$1 == n && $2 == s { $1 = ""; $2 = ""; print }' "$src/dv/tests/tests.txt")
    # shellcheck disable=SC2086
    timeout "$timeout_s" "$model/sim" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1
  else
    timeout "$timeout_s" "$model/sim" +TEST="$name" +SEED="$seed" > "$log" 2>&1
  fi
  rc=$?
  if [ $rc -eq 124 ]; then
    echo timeout
  elif [ $rc -eq 0 ] && [ "$tb" = top ] && grep -qx "PASS $name" "$log" &&
    ! grep -qE "%Error|%Fatal|^FAIL " "$log"; then
    echo pass
  elif [ $rc -eq 0 ] && [ "$tb" != top ] && grep -q "^PASS" "$log" &&
    ! grep -qiE "assertion|%Error|^FAIL" "$log"; then
    echo pass
  elif grep -qiE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" "$log"; then
    echo fail
  else
    echo "no verdict (exit code $rc, no message)"
  fi
}

# =============================================================================
# Baseline
# =============================================================================

# The baseline builds and runs while the mutants are verilated. Its models
# stay in the build folder, so a later run only recompiles what changed.
tbs=$(echo "$rows" | cut -f7 | cut -d: -f1 | sort -u)
tests=$(echo "$rows" | cut -f7 | sort -u)
mkdir -p "$build/base"
rm -f "$build"/base/*.built "$build"/base/*.result

baseline() {
  local tb=$1 model=$build/base/$1 test result
  rm -rf "$model.new"
  if verilate "$src" "$tb" "$model.new" > "$model.build.log" 2>&1 &&
    finish_model "$tb" "$model" "" >> "$model.build.log" 2>&1; then
    echo built > "$model.built"
  else
    echo "build error" > "$model.built"
  fi
  for test in $(echo "$tests" | grep "^$tb:"); do
    if [ "$(cat "$model.built")" = built ]; then
      result=$(run_test "$model" "$test" "$build/base/$test.log")
    else
      result="not built"
    fi
    echo "$result" > "$build/base/$test.result"
  done
}

for tb in $tbs; do
  echo "baseline: building $tb"
  baseline "$tb" &
done

# =============================================================================
# Mutants
# =============================================================================

plant() {
  python3 - "$@" << 'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if not (number <= len(lines) and lines[number - 1].strip() == old):
    found = [i + 1 for i, text in enumerate(lines) if text.strip() == old]
    if len(found) != 1:
        sys.exit(1)
    number = found[0]
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
EOF
}

mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/$id tb=${test%%:*} start result reason verdict
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp -r "$src/rtl" "$dir/src/"
  ln -s "$src/dv" "$dir/src/dv"

  if ! plant "$dir/src/$file" "$line" "$old" "$new"; then
    verdict="gone"
    reason="line not found in $file"
  elif ! verilate "$dir/src" "$tb" "$dir/model.new" > "$dir/build.log" 2>&1 &&
    [ "$(await "$build/base/$tb.built")" = built ]; then
    verdict="build error"
    reason="see $dir/build.log"
  elif [ "$(await "$build/base/$tb.built")" != built ]; then
    verdict="not run"
    reason="the baseline does not build"
  elif ! finish_model "$tb" "$dir/model" "$build/base/$tb" >> "$dir/build.log" 2>&1; then
    verdict="build error"
    reason="see $dir/build.log"
  elif [ "$(await "$build/base/$test.result")" != pass ]; then
    verdict="not run"
    reason="the test fails without the mutant"
  else
    result=$(run_test "$dir/model" "$test" "$dir/test.log")
    reason=$(grep -m1 -iE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" \
      "$dir/test.log" | cut -c1-110)
    case $result in
      pass) verdict=survived ;;
      fail) verdict=killed ;;
      timeout) verdict="timeout"; reason="no verdict after ${timeout_s}s" ;;
      *) verdict="no verdict"; reason=$result ;;
    esac
  fi
  rm -rf "$dir/model" "$dir/model.new"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" \
    "$(( $(date +%s) - start ))" "$reason" > "$dir/result"
}

# run the mutants side by side, the baseline holding slots of its own
while IFS=$'\t' read -r id file line old new unit test <&3; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done 3<<< "$rows"
wait

# =============================================================================
# Report
# =============================================================================

base_fail=0
for test in $tests; do
  result=$(cat "$build/base/$test.result" 2> /dev/null || echo "no result")
  echo "baseline: $test $result"
  [ "$result" = pass ] || base_fail=1
done

killed=0
survived=0
excused=0
other=0
while IFS=$'\t' read -r id _ <&3; do
  if [ ! -f "$build/$id/result" ]; then
    printf '%-5s %s\n' "$id" "no result"
    other=$((other + 1))
    continue
  fi
  IFS=$'\t' read -r _ verdict test seconds reason < "$build/$id/result"
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        excused=$((excused + 1))
        verdict=waived
        reason=${waived[$id]}
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
  printf '%-5s %-12s %-22s %5ss  %s\n' "$id" "$verdict" "$test" "$seconds" "$reason"
done 3<<< "$rows"

echo "$killed killed, $survived survived, $excused waived, $other without a verdict" \
  "in $(( $(date +%s) - start_all ))s"
[ $base_fail -eq 0 ] || fail "a baseline test does not pass"
[ $survived -eq 0 ] && [ $other -eq 0 ]
