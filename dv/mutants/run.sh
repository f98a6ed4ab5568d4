#!/usr/bin/env bash
# =============================================================================
# run.sh : plant each mutant in a copy of the RTL and run its test
# =============================================================================
set -u

fail() {
  echo "mutants: $*" >&2
  exit 1
}

ci=0
if [ "${1:-}" = --ci ]; then
  ci=1
  shift
fi
[ $# -ge 1 ] || fail "usage: run.sh [--ci] BUILD [ID ...]"
build=$1
shift

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/dv/mutants
jobs=${HWD_MUTANT_JOBS:-$(nproc)}
timeout_s=${HWD_MUTANT_TIMEOUT:-900}
start_all=$(date +%s)

# A top-level test of a mutant ends on the testbench's cycle limit at this
# multiple of the cycles its baseline run took, so a hang ends on the
# testbench's own watchdog well inside the wall clock.
cycle_factor=3

mkdir -p "$build"
build=$(cd "$build" && pwd)

[ "$jobs" -ge 1 ] 2> /dev/null || fail "bad job count $jobs"
for tool in verilator python3 make timeout cmp; do
  command -v "$tool" > /dev/null || fail "required tool $tool is not installed"
done

# =============================================================================
# Table, waivers, proofs and selection
# =============================================================================

[ -f "$here/mutants.tsv" ] || fail "no mutant table"
rows=$(grep -v '^#' "$here/mutants.tsv" | tail -n +2 | grep -v '^$')
[ -n "$rows" ] || fail "the mutant table has no rows"
bad=$(echo "$rows" | awk -F'\t' 'NF != 7 || $1 !~ /^m[0-9]+$/ ||
  $7 !~ /^(top|trk|snp|data):[a-z0-9_]+:[0-9]+$/ { print $1 }')
[ -z "$bad" ] || fail "malformed table rows: $bad"

# Each line of a waiver or proof list names a row and gives a reason.
declare -A waived=() proved=()
read_list() {
  local file=$here/$1 id reason
  local -n into=$2
  [ -f "$file" ] || return 0
  while IFS=$'\t' read -r id reason; do
    case "$id" in '' | \#*) continue ;; esac
    [ -n "${reason// /}" ] || fail "$1: $id gives no reason"
    echo "$rows" | cut -f1 | grep -qx "$id" || fail "$1: $id names no row"
    into[$id]=$reason
  done < "$file"
}
read_list waivers.tsv waived
read_list proofs.tsv proved
[ ${#waived[@]} -le 2 ] || fail "${#waived[@]} rows are waived, at most 2 may be"
for id in "${!proved[@]}"; do
  [ -z "${waived[$id]:-}" ] || fail "row $id is both waived and proved"
done

if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
elif [ $ci -eq 1 ]; then
  [ -f "$here/ci_units.txt" ] || fail "no list of units in CI"
  units=" $(grep -v '^#' "$here/ci_units.txt" | tr -s ' \n' ' ') "
  rows=$(echo "$rows" | awk -F'\t' -v units="$units" 'index(units, " " $6 " ")')
fi
[ -n "$rows" ] || fail "no mutant rows selected"

proof_rows=$(echo "$rows" | awk -F'\t' -v p=" ${!proved[*]} " 'index(p, " " $1 " ")')
test_rows=$(echo "$rows" | awk -F'\t' -v p=" ${!proved[*]} " '!index(p, " " $1 " ")')
if [ -n "$proof_rows" ]; then
  for tool in eqy yosys; do
    command -v "$tool" > /dev/null || fail "required tool $tool is not installed"
  done
fi
tests=$(echo "$test_rows" | cut -f7 | grep -v '^$' | sort -u)

# =============================================================================
# Builds
# =============================================================================

# Every run works on one snapshot of the tree. Each copy sits one folder
# below its own models and Verilator is given relative file names, so the
# C++ of a mutant differs from the baseline only where the RTL does. The
# testbench is copied with its times rather than linked, because Verilator
# resolves links and the makefile would name another folder.
base=$build/base
src=$base/src
rm -rf "$src"
mkdir -p "$src"
cp -r "$root/rtl" "$root/dv" "$src/"
rm -f "$base"/*.built "$base"/*.result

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
  local flags=(--cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -fno-dfg
    --top-module "$(top_of "$tb")" -Mdir "$out" -o sim -CFLAGS -O0)
  if [ "$tb" = top ]; then
    (cd "$copy" && HWD_ROOT=. verilator "${flags[@]}" \
      --output-split 20000 --output-split-cfuncs 2000 --x-assign unique --x-initial unique \
      -f rtl/macros.f -f rtl/hwd_dcoh.f +incdir+dv/tb \
      dv/tb/hwd_tb_pkg.sv dv/tb/hwd_tb_axi.sv dv/tb/hwd_tb_host.sv \
      dv/tb/hwd_tb_top.sv dv/ref/hwd_ref.c)
  else
    # shellcheck disable=SC2046
    (cd "$copy" && verilator "${flags[@]}" -O2 $(unit_files rtl/"$tb") \
      dv/unit/"$tb"/"$(top_of "$tb")".sv)
  fi
}

# A model is verilated into a scratch folder, and only the files that differ
# from the reference build replace their copies, so make recompiles just
# those.
finish_model() {
  local tb=$1 out=$2 from=$3 file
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

# Every step holds one token of a FIFO while it runs, and the makes take
# more from the same FIFO as GNU make jobserver clients, so no more than the
# given number of jobs ever run.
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
# Steps
# =============================================================================

# A test passes on the terms of the project's own runners. A failure is a
# kill only when the testbench, an assertion or the cycle watchdog reports
# it, and a wall-clock timeout or a silent crash decides nothing.
run_test() {
  local model=$1 test=$2 log=$3 limit=${4:-} tb name seed args="" rc
  IFS=: read -r tb name seed <<< "$test"
  if [ "$tb" = top ]; then
    args=$(awk -v n="$name" -v s="$seed" \
      '$1 == n && $2 == s { $1 = ""; $2 = ""; print }' "$src/dv/tests/tests.txt")
    if [ -n "$limit" ] && [[ " $args " != *" +CYCLES="* ]]; then
      args="$args +CYCLES=$limit"
    fi
    args="$args +verilator+seed+$seed +verilator+rand+reset+2"
  fi
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$model/sim" +TEST="$name" +SEED="$seed" $args > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo timeout
  elif [ $rc -eq 0 ] && { { [ "$tb" = top ] && grep -qx "PASS $name" "$log" &&
    ! grep -qE "%Error|%Fatal|^FAIL " "$log"; } ||
    { [ "$tb" != top ] && grep -q "^PASS" "$log" &&
      ! grep -qiE "assertion|%Error|^FAIL" "$log"; }; }; then
    echo pass
  elif grep -qiE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" "$log"; then
    echo fail
  else
    echo "no verdict (exit code $rc, no message)"
  fi
}

# Replace the named line, or the one line elsewhere in the file that holds
# the old text when the line has moved.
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
text = lines[number - 1]
lines[number - 1] = text[:len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
EOF
}

record() {
  printf '%s\t%s\t%s\t%s\t%s\n' "$1" "$2" "$3" "$(( $(date +%s) - $4 ))" "$5" > "$build/$1/result"
}

# A baseline builds once per testbench and keeps its objects, so a later
# run only recompiles what changed. Its tests run on the default limit.
baseline() {
  local tb=$1 test verdict=built
  rm -rf "$base/$tb.new"
  verilate "$src" "$tb" "$base/$tb.new" > "$base/$tb.build.log" 2>&1 &&
    finish_model "$tb" "$base/$tb" "" >> "$base/$tb.build.log" 2>&1 || verdict="build error"
  echo "$verdict" > "$base/$tb.built"
  for test in $(echo "$tests" | grep "^$tb:"); do
    if [ "$verdict" = built ]; then
      run_test "$base/$tb" "$test" "$base/$test.log" > "$base/$test.result.new"
    else
      echo "not built" > "$base/$test.result.new"
    fi
    mv "$base/$test.result.new" "$base/$test.result"
  done
  give
}

# Copy the sources, plant the fault and verilate, then give the token back
# while the baseline is awaited, and compile against it and run the test.
mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/$id tb=${test%%:*} start built verdict reason limit=""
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
  while [ ! -f "$base/$test.result" ]; do
    sleep 1
  done
  take

  reason=""
  if [ "$(cat "$base/$tb.built")" != built ]; then
    verdict="not run"
    reason="the baseline does not build"
  elif [ $built -ne 0 ] ||
    ! finish_model "$tb" "$dir/model" "$base/$tb" >> "$dir/build.log" 2>&1; then
    verdict="build error"
    reason="see $dir/build.log"
  elif [ "$(cat "$base/$test.result")" != pass ]; then
    verdict="not run"
    reason="the test fails without the mutant"
  else
    if [ "$tb" = top ]; then
      limit=$(sed -n 's/^\([0-9][0-9]*\) cycles simulated$/\1/p' "$base/$test.log" | tail -n 1)
      limit=$(( ${limit:-0} * cycle_factor ))
    fi
    if [ "$tb" = top ] && [ "$limit" -eq 0 ]; then
      verdict="no verdict"
      reason="the baseline log gives no cycle count"
    else
      verdict=$(run_test "$dir/model" "$test" "$dir/test.log" "$limit")
      reason=$(grep -m1 -iE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" \
        "$dir/test.log" | cut -c1-110)
      case $verdict in
        pass) verdict=survived ;;
        fail) verdict=killed ;;
        timeout) reason="no verdict after ${timeout_s}s" ;;
        *) reason=$verdict; verdict="no verdict" ;;
      esac
    fi
  fi
  record "$id" "$verdict" "$test" "$start" "$reason"
  rm -rf "$dir/model" "$dir/model.new"
  give
}

# Equivalence of the mutated module with the original, read for synthesis
# so that assertions drop out. Registers are matched by name and every
# partition must be proved. Plain SAT stalls on the wide address compares of
# two identical cones, so a partition it cannot settle in 20 s goes to PDR.
prove() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/$id start module files side reason
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp -r "$src/rtl" "$dir/src/"
  if ! plant "$dir/src/$file" "$line" "$old" "$new"; then
    record "$id" gone "$test" "$start" "line not found in $file"
    give
    return
  fi
  module=$(basename "$file" .sv)
  files=$(cd "$src" && unit_files "$(dirname "$file")" | tr '\n' ' ')
  {
    for side in "gold $src" "gate $dir/src"; do
      set -- $side
      printf '[%s]\nread_slang -D SYNTHESIS --top %s %s\n' "$1" "$module" "${files//rtl\//$2/rtl/}"
      printf 'prep -top %s\nmemory_map\nopt_clean\n\n' "$module"
    done
    printf '[strategy sat]\nuse sat\ndepth 1\ntimeout 20\n\n'
    printf '[strategy pdr]\nuse sby\nengine abc pdr\n'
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
# Run
# =============================================================================

# proofs first, as they take longest, then the baselines and the mutants
while IFS=$'\t' read -r id file line old new _ test <&3; do
  [ -n "$id" ] || continue
  take
  prove "$id" "$file" "$line" "$old" "$new" "$test" &
done 3<<< "$proof_rows"

for tb in $(echo "$tests" | cut -d: -f1 | sort -u); do
  take
  echo "baseline: building $tb"
  baseline "$tb" &
done

while IFS=$'\t' read -r id file line old new _ test <&3; do
  [ -n "$id" ] || continue
  take
  mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done 3<<< "$test_rows"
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
