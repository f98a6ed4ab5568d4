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
proofs=$here/proofs.tsv
ci_units=$here/ci_units.txt
jobs=${HWD_MUTANT_JOBS:-$(nproc)}
timeout_s=${HWD_MUTANT_TIMEOUT:-900}
start_all=$(date +%s)

# A top-level test of a mutant ends on the testbench's cycle limit at this
# multiple of the cycles its baseline run took. A hang then ends on the
# testbench's own watchdog in about a minute at -O0, well inside the wall
# clock, while a passing run keeps ample margin.
cycle_factor=3

mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "mutants: $*" >&2
  exit 1
}

[ "$jobs" -ge 1 ] 2> /dev/null || fail "bad job count $jobs"
for tool in verilator python3 make timeout cmp; do
  command -v "$tool" > /dev/null || fail "required tool $tool is not installed"
done

# =============================================================================
# Table, waivers, proofs and selection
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

# A row listed in the proofs is checked by an equivalence proof of its module
# instead of a test, and fails the run unless the proof passes.
declare -A proved=()
if [ -f "$proofs" ]; then
  while IFS=$'\t' read -r id reason; do
    case "$id" in '' | \#*) continue ;; esac
    [ -n "${reason// /}" ] || fail "proof $id gives no reason"
    echo "$rows" | cut -f1 | grep -qx "$id" || fail "proof $id names no row"
    [ -z "${waived[$id]:-}" ] || fail "row $id is both waived and proved"
    proved[$id]=$reason
  done < "$proofs"
fi

if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
elif [ $ci -eq 1 ]; then
  [ -f "$ci_units" ] || fail "no list of units in CI"
  units=" $(grep -v '^#' "$ci_units" | tr -s ' \n' ' ') "
  rows=$(echo "$rows" | awk -F'\t' -v units="$units" 'index(units, " " $6 " ")')
fi
[ -n "$rows" ] || fail "no mutant rows selected"

if [ ${#proved[@]} -gt 0 ]; then
  for tool in eqy yosys; do
    command -v "$tool" > /dev/null || fail "required tool $tool is not installed"
  done
fi

# =============================================================================
# Source snapshot
# =============================================================================

# Every run works on one snapshot of the tree. Each copy sits one folder
# below its own models and Verilator is given relative file names, so the
# C++ and makefiles of a mutant differ from the baseline only where the RTL
# does. The testbench is copied with its times rather than linked, because
# Verilator resolves links and the makefile would name another folder.
base=$build/base
src=$base/src
rm -rf "$src"
mkdir -p "$src"
cp -r "$root/rtl" "$root/dv" "$src/"

# =============================================================================
# Builds
# =============================================================================

top_of() {
  if [ "$1" = top ]; then
    echo hwd_tb_top
  else
    basename "$src/dv/unit/$1"/hwd_*_tb.sv .sv
  fi
}

# shared package and common cells, then one unit folder with its packages first
unit_files() {
  grep -E '^\+incdir|/rtl/(pkg|common)/' rtl/hwd_dcoh.f | sed -e 's|\${HWD_ROOT}/||'
  ls "$1"/*_pkg.sv 2> /dev/null
  ls "$1"/*.sv | grep -v '_pkg\.sv$'
}

# The flags follow the project's own test runners, except that the C++ is
# compiled without optimization and the DFG pass is off. DFG numbers its
# temporaries across the whole design, so with it on a mutant often changes
# the model header and recompiles every file.
verilate() {
  local copy=$1 tb=$2 out=$3
  local files
  if [ "$tb" = top ]; then
    (cd "$copy" && HWD_ROOT=. verilator --cc --exe --main --timing --assert \
      -Wno-fatal -Wno-lint -Wno-style -fno-dfg \
      --top-module hwd_tb_top -Mdir "$out" -o sim \
      -CFLAGS -O0 --output-split 20000 --output-split-cfuncs 2000 \
      --x-assign unique --x-initial unique \
      -f rtl/macros.f -f rtl/hwd_dcoh.f +incdir+dv/tb \
      dv/tb/hwd_tb_pkg.sv dv/tb/hwd_tb_axi.sv dv/tb/hwd_tb_host.sv \
      dv/tb/hwd_tb_top.sv dv/ref/hwd_ref.c)
  else
    files=$(cd "$copy" && unit_files rtl/"$tb")
    # shellcheck disable=SC2086
    (cd "$copy" && verilator --cc --exe --main --timing --assert -O2 \
      -Wno-fatal -Wno-lint -Wno-style -fno-dfg -CFLAGS -O0 \
      --top-module "$(top_of "$tb")" -Mdir "$out" -o sim \
      $files dv/unit/"$tb"/"$(top_of "$tb")".sv)
  fi
}

# A model is verilated into a scratch folder, and only the files that differ
# from the reference build replace their copies. Make then compiles just
# those, which cuts a mutant build from minutes to seconds. A mutant that
# adds or removes a variable still changes the header and rebuilds it all.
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
  make -C "$out" -f "V$(top_of "$tb").mk" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
}

# wait for a step of another job and give its outcome
await() {
  while [ ! -f "$1" ]; do
    sleep 1
  done
  cat "$1"
}

# Every step holds one token of a FIFO while it runs, and the makes take
# more from the same FIFO as GNU make jobserver clients. A build that
# recompiles every file then spreads over the idle tokens, and no more than
# the given number of jobs ever run.
tokens=$build/tokens
rm -f "$tokens"
mkfifo "$tokens"
exec 7<> "$tokens"
printf "%${jobs}s" "" | tr ' ' + >&7
export MAKEFLAGS="-j --jobserver-auth=fifo:$tokens"

take() {
  local token
  read -r -n 1 -u 7 token
}

give() {
  printf + >&7
}

# =============================================================================
# Test run
# =============================================================================

# A test passes on the same terms as in the project's own runners. A failure
# counts as a kill only when the testbench, an assertion or the cycle
# watchdog reports it. A wall-clock timeout or a crash without a message
# decides nothing.
run_test() {
  local model=$1 test=$2 log=$3 limit=${4:-}
  local tb name seed args rc
  IFS=: read -r tb name seed <<< "$test"
  args=""
  if [ "$tb" = top ]; then
    args=$(awk -v n="$name" -v s="$seed" \
      '$1 == n && $2 == s { $1 = ""; $2 = ""; print }' "$src/dv/tests/tests.txt")
    case " $args " in
      *" +CYCLES="*) ;;
      *) [ -z "$limit" ] || args="$args +CYCLES=$limit" ;;
    esac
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
# Mutant steps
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

record() {
  local id=$1 verdict=$2 test=$3 start=$4 reason=$5
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$verdict" "$test" \
    "$(( $(date +%s) - start ))" "$reason" > "$build/$id/result"
}

# Copy the sources, plant the fault and verilate, then compile against the
# baseline model and run the test. The token is given back while the
# baseline is awaited.
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/$id tb=${test%%:*} start built verdict reason limit result
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp -r "$src/rtl" "$dir/src/"
  cp -rp "$src/dv" "$dir/src/"
  if ! plant "$dir/src/$file" "$line" "$old" "$new"; then
    record "$id" gone "$test" "$start" "line not found in $file"
    give
    return
  fi
  verilate "$dir/src" "$tb" "$dir/model.new" > "$dir/build.log" 2>&1
  built=$?
  give
  await "$base/$test.result" > /dev/null
  take

  if [ "$(cat "$base/$tb.built")" != built ]; then
    record "$id" "not run" "$test" "$start" "the baseline does not build"
  elif [ $built -ne 0 ] ||
    ! finish_model "$tb" "$dir/model" "$base/$tb" >> "$dir/build.log" 2>&1; then
    record "$id" "build error" "$test" "$start" "see $dir/build.log"
  elif [ "$(cat "$base/$test.result")" != pass ]; then
    record "$id" "not run" "$test" "$start" "the test fails without the mutant"
  else
    limit=""
    if [ "$tb" = top ]; then
      limit=$(sed -n 's/^\([0-9][0-9]*\) cycles simulated$/\1/p' "$base/$test.log" | tail -n 1)
      limit=$(( ${limit:-0} * cycle_factor ))
    fi
    if [ "$tb" = top ] && [ "$limit" -eq 0 ]; then
      verdict="no verdict"
      reason="the baseline log gives no cycle count"
    else
      result=$(run_test "$dir/model" "$test" "$dir/test.log" "$limit")
      reason=$(grep -m1 -iE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" \
        "$dir/test.log" | cut -c1-110)
      case $result in
        pass) verdict=survived ;;
        fail) verdict=killed ;;
        timeout) verdict="timeout"; reason="no verdict after ${timeout_s}s" ;;
        *) verdict="no verdict"; reason=$result ;;
      esac
    fi
    record "$id" "$verdict" "$test" "$start" "$reason"
  fi
  rm -rf "$dir/model" "$dir/model.new"
  give
}

# A baseline builds once per testbench and keeps its objects, so a later run
# only recompiles what changed. Its tests run on the default cycle limit.
baseline() {
  local tb=$1 test result
  rm -rf "$base/$tb.new"
  if verilate "$src" "$tb" "$base/$tb.new" > "$base/$tb.build.log" 2>&1 &&
    finish_model "$tb" "$base/$tb" "" >> "$base/$tb.build.log" 2>&1; then
    echo built > "$base/$tb.built"
  else
    echo "build error" > "$base/$tb.built"
  fi
  for test in $(echo "$tests" | grep "^$tb:"); do
    if [ "$(cat "$base/$tb.built")" = built ]; then
      result=$(run_test "$base/$tb" "$test" "$base/$test.log")
    else
      result="not built"
    fi
    echo "$result" > "$base/$test.result"
  done
  give
}

# Equivalence of the mutated module with the original, read for synthesis so
# that assertions drop out. Registers are matched by name and every
# partition must be proved. Plain SAT stalls on the wide address compares of
# two identical cones, so a partition it cannot settle in 20 s goes to PDR,
# whose structural hashing merges them.
prove() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/$id start module files reason
  rm -rf "$dir"
  mkdir -p "$dir/src"
  start=$(date +%s)
  cp -r "$src/rtl" "$dir/src/"
  if ! plant "$dir/src/$file" "$line" "$old" "$new"; then
    record "$id" gone "$test" "$start" "line not found in $file"
    give
    return
  fi
  module=$(basename "$file" .sv)
  files=$(cd "$src" && unit_files "$(dirname "$file")" | tr '\n' ' ')
  {
    echo "[gold]"
    echo "read_slang -D SYNTHESIS --top $module ${files//rtl\//$src/rtl/}"
    echo "prep -top $module"
    echo "memory_map"
    echo "opt_clean"
    echo
    echo "[gate]"
    echo "read_slang -D SYNTHESIS --top $module ${files//rtl\//$dir/src/rtl/}"
    echo "prep -top $module"
    echo "memory_map"
    echo "opt_clean"
    echo
    echo "[strategy sat]"
    echo "use sat"
    echo "depth 1"
    echo "timeout 20"
    echo
    echo "[strategy pdr]"
    echo "use sby"
    echo "engine abc pdr"
  } > "$dir/equiv.eqy"
  if (cd "$dir" && timeout "$timeout_s" eqy -f -j 1 equiv.eqy > eqy.log 2>&1) &&
    [ -f "$dir/equiv/PASS" ] && grep -q "DONE (PASS, rc=0)" "$dir/eqy.log"; then
    record "$id" proved "eqy:$module" "$start" ""
  else
    reason=$(grep -m1 -E "Could not prove|ERROR|Error" "$dir/eqy.log" | cut -c1-110)
    record "$id" "not proved" "eqy:$module" "$start" "${reason:-see $dir/eqy.log}"
  fi
  give
}

# =============================================================================
# Baseline and mutants
# =============================================================================

tests=$(echo "$rows" | awk -F'\t' -v p=" ${!proved[*]} " '!index(p, " " $1 " ")' |
  cut -f7 | sort -u)
tbs=$(echo "$tests" | cut -d: -f1 | sort -u)
mkdir -p "$base"
rm -f "$base"/*.built "$base"/*.result

# proofs first, as they take longest, then the baselines
while IFS=$'\t' read -r id file line old new unit test <&3; do
  [ -n "${proved[$id]:-}" ] || continue
  take
  prove "$id" "$file" "$line" "$old" "$new" "$test" &
done 3<<< "$rows"

for tb in $tbs; do
  take
  echo "baseline: building $tb"
  baseline "$tb" &
done

while IFS=$'\t' read -r id file line old new unit test <&3; do
  [ -z "${proved[$id]:-}" ] || continue
  take
  mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done 3<<< "$rows"
wait
exec 7>&-
rm -f "$tokens"

# =============================================================================
# Report
# =============================================================================

base_fail=0
for test in $tests; do
  result=$(cat "$base/$test.result" 2> /dev/null || echo "no result")
  echo "baseline: $test $result"
  [ "$result" = pass ] || base_fail=1
done

killed=0
survived=0
excused=0
equivalent=0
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
    proved)
      equivalent=$((equivalent + 1))
      reason=${proved[$id]:0:110} ;;
    survived)
      if [ -n "${waived[$id]:-}" ]; then
        excused=$((excused + 1))
        verdict=waived
        reason=${waived[$id]:0:110}
      else
        survived=$((survived + 1))
      fi ;;
    *) other=$((other + 1)) ;;
  esac
  printf '%-5s %-12s %-26s %5ss  %s\n' "$id" "$verdict" "$test" "$seconds" "$reason"
done 3<<< "$rows"

echo "$killed killed, $equivalent proved equivalent, $survived survived," \
  "$excused waived, $other without a verdict in $(( $(date +%s) - start_all ))s"
[ $base_fail -eq 0 ] || fail "a baseline test does not pass"
[ $survived -eq 0 ] && [ $other -eq 0 ]
