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
[ "${1:-}" = --ci ] && ci=1 && shift
[ $# -ge 1 ] || fail "usage: run.sh [--ci] BUILD [ID ...]"
mkdir -p "$1"
build=$(cd "$1" && pwd)
shift

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
jobs=${HWD_MUTANT_JOBS:-$(nproc)}
[ "$jobs" -ge 1 ] 2> /dev/null || fail "bad job count $jobs"
start_all=$(date +%s)
timeout_s=900

# A top-level test of a mutant stops at this multiple of the cycles of its
# baseline run, so a hang ends on the testbench watchdog well inside the
# wall clock.
cycle_factor=3

# =============================================================================
# Table, waivers, proofs and selection
# =============================================================================

rows=$(grep -v -e '^#' -e '^$' "$here/mutants.tsv" | tail -n +2)
bad=$(awk -F'\t' 'NF != 7 || $1 !~ /^m[0-9]+$/ ||
  $7 !~ /^(top|trk|snp|data):[a-z0-9_]+:[0-9]+$/ { print $1 }' <<< "$rows")
[ -n "$rows" ] && [ -z "$bad" ] || fail "the mutant table is empty or malformed $bad"

declare -A waived=() proved=()
read_list() {
  local -n into=$2
  local id reason
  [ -f "$here/$1" ] || return 0
  while IFS=$'\t' read -r id reason; do
    case $id in '' | \#*) continue ;; esac
    [ -n "${reason// /}" ] || fail "$1: $id gives no reason"
    cut -f1 <<< "$rows" | grep -qx -- "$id" || fail "$1: $id names no row"
    [ -z "${waived[$id]:-}${proved[$id]:-}" ] || fail "row $id is listed twice"
    into[$id]=$reason
  done < "$here/$1"
}
read_list waivers.tsv waived
read_list proofs.tsv proved
[ ${#waived[@]} -le 2 ] || fail "${#waived[@]} rows are waived, at most 2 may be"

if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<< "$rows")
elif [ $ci -eq 1 ]; then
  units=" $(grep -v '^#' "$here/ci_units.txt" | tr -s ' \n' ' ') "
  rows=$(awk -F'\t' -v units="$units" 'index(units, " " $6 " ")' <<< "$rows")
fi
[ -n "$rows" ] || fail "no mutant rows selected"

# rows with a proof, or with "!" those with a test
pick() {
  awk -F'\t' -v p=" ${!proved[*]} " "$1"'index(p, " " $1 " ")' <<< "$rows"
}
tests=$(pick ! | cut -f7 | sort -u)

# =============================================================================
# Models
# =============================================================================

# Every copy of the tree sits one folder below its models and Verilator is
# given relative file names, so the C++ of a mutant differs from the
# baseline only where the RTL does. The testbench is copied rather than
# linked, because Verilator resolves links into the generated makefile.
base=$build/base
src=$base/src
rm -rf "$src" "$base"/*.result
mkdir -p "$src"
cp -r "$root/rtl" "$root/dv" "$src/"

top_of() {
  if [ "$1" = top ]; then
    echo hwd_tb_top
  else
    basename "$src/dv/unit/$1"/hwd_*_tb.sv .sv
  fi
}

# shared package and cells, then one unit with its packages first
unit_files() {
  grep -E '^\+incdir|/rtl/(pkg|common)/' rtl/hwd_dcoh.f | sed -e 's|\${HWD_ROOT}/||'
  ls "$1"/*_pkg.sv 2> /dev/null
  ls "$1"/*.sv | grep -v '_pkg\.sv$'
}

# The DFG pass is off because it numbers temporaries across the whole
# design, and with it a one-line mutant often changes the model header and
# recompiles every file.
verilate() {
  local copy=$1 tb=$2 out=$3
  (
    cd "$copy" || exit 1
    if [ "$tb" = top ]; then
      set -- --output-split 20000 --output-split-cfuncs 2000 --x-assign unique \
        --x-initial unique -f rtl/macros.f -f rtl/hwd_dcoh.f +incdir+dv/tb dv/tb/hwd_tb_pkg.sv \
        dv/tb/hwd_tb_axi.sv dv/tb/hwd_tb_host.sv dv/tb/hwd_tb_top.sv dv/ref/hwd_ref.c
    else
      set -- -O2 $(unit_files rtl/"$tb") dv/unit/"$tb"/"$(top_of "$tb")".sv
    fi
    HWD_ROOT=. verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -fno-dfg --top-module "$(top_of "$tb")" -Mdir "$out" -o sim -CFLAGS -O0 "$@"
  )
}

# copy in only the changed files, so make recompiles just those
finish_model() {
  local tb=$1 out=$2 from=$3 file
  [ -z "$from" ] || { rm -rf "$out" && cp -a "$from" "$out"; }
  mkdir -p "$out"
  for file in "$out.new"/*; do
    cmp -s "$file" "$out/${file##*/}" || cp "$file" "$out/"
  done
  rm -rf "$out.new"
  make -C "$out" -f "V$(top_of "$tb").mk" OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
}

# job tokens, shared with make as jobserver clients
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

# pass and fail on the terms of the project's test runners
run_test() {
  local model=$1 test=$2 log=$3 limit=${4:-} tb name seed args="" rc
  local pass="^PASS" bad=(-qiE "assertion|%Error|^FAIL")
  IFS=: read -r tb name seed <<< "$test"
  if [ "$tb" = top ]; then
    pass="^PASS $name\$"
    bad=(-qE "%Error|%Fatal|^FAIL ")
    args=$(awk -v n="$name" -v s="$seed" \
      '$1 == n && $2 == s { $1 = ""; $2 = ""; print }' "$src/dv/tests/tests.txt")
    [ -z "$limit" ] || [[ " $args " == *" +CYCLES="* ]] || args="$args +CYCLES=$limit"
    args="$args +verilator+seed+$seed +verilator+rand+reset+2"
  fi
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$model/sim" +TEST="$name" +SEED="$seed" $args > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo timeout
  elif [ $rc -eq 0 ] && grep -q "$pass" "$log" && ! grep "${bad[@]}" "$log"; then
    echo pass
  elif grep -qiE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" "$log"; then
    echo fail
  else
    echo "no verdict (exit code $rc, no message)"
  fi
}

# one build per testbench, kept so that later runs recompile only changes
baseline() {
  local tb=$1 test built=1
  rm -rf "$base/$tb.new"
  verilate "$src" "$tb" "$base/$tb.new" > "$base/$tb.build.log" 2>&1 &&
    finish_model "$tb" "$base/$tb" "" >> "$base/$tb.build.log" 2>&1 || built=0
  for test in $(grep "^$tb:" <<< "$tests"); do
    if [ $built -eq 1 ]; then
      run_test "$base/$tb" "$test" "$base/$test.log" > "$base/$test.result.new"
    else
      echo "not built" > "$base/$test.result.new"
    fi
    mv "$base/$test.result.new" "$base/$test.result"
  done
  give
}

# =============================================================================
# Rows
# =============================================================================

# the named line, or the one line elsewhere that holds the old text
plant() {
  python3 - "$@" << 'EOF'
import sys
path, at, old, new = sys.argv[1], int(sys.argv[2]) - 1, sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
found = [i for i, text in enumerate(lines) if text.strip() == old]
if at not in found:
    if len(found) != 1:
        sys.exit(1)
    at = found[0]
lines[at] = lines[at][:len(lines[at]) - len(lines[at].lstrip())] + new
open(path, "w").write("\n".join(lines))
EOF
}

record() {
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$1" "$2" "$(( $(date +%s) - start ))" "$3" > "$dir/result"
}

# Equivalence of the mutated module with the original, read for synthesis
# so that assertions drop out. Plain SAT stalls on the wide address compares
# of two identical cones, so a partition it cannot settle in 20 s goes to PDR.
prove() {
  local module files side reason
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
    record proved "eqy:$module" ""
  else
    reason=$(grep -m1 -E "Could not prove|ERROR|Error" "$dir/eqy.log" | cut -c1-110)
    record "not proved" "eqy:$module" "${reason:-see $dir/eqy.log}"
  fi
}

# The token is given back while the baseline is awaited, so a mutant that
# has verilated never holds up the baseline it depends on.
mutant() {
  local tb=${test%%:*} built result verdict reason="" limit=""
  verilate "$dir/src" "$tb" "$dir/model.new" > "$dir/build.log" 2>&1
  built=$?
  give
  while [ ! -f "$base/$test.result" ]; do
    sleep 1
  done
  take

  result=$(cat "$base/$test.result")
  if [ "$tb" = top ]; then
    limit=$(sed -n 's/^\([0-9][0-9]*\) cycles simulated$/\1/p' "$base/$test.log" 2> /dev/null | tail -n 1)
    limit=$(( ${limit:-0} * cycle_factor ))
  fi
  if [ "$result" != pass ]; then
    verdict="not run" reason="the baseline gives $result"
  elif [ $built -ne 0 ] ||
    ! finish_model "$tb" "$dir/model" "$base/$tb" >> "$dir/build.log" 2>&1; then
    verdict="build error" reason="see $dir/build.log"
  elif [ "$limit" = 0 ]; then
    verdict="no verdict" reason="the baseline log gives no cycle count"
  else
    verdict=$(run_test "$dir/model" "$test" "$dir/test.log" "$limit")
    reason=$(grep -m1 -iE "^FAIL|%Error|%Fatal|assertion|TB ERROR|REF ERROR" \
      "$dir/test.log" | cut -c1-110)
    case $verdict in
      pass) verdict=survived ;;
      fail) verdict=killed ;;
      timeout) reason="no verdict after ${timeout_s}s" ;;
      *) reason=$verdict verdict="no verdict" ;;
    esac
  fi
  record "$verdict" "$test" "$reason"
  rm -rf "$dir/model" "$dir/model.new"
}

# plant in a fresh copy, then prove or test
row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$7 dir=$build/$1 start
  start=$(date +%s)
  rm -rf "$dir"
  mkdir -p "$dir/src"
  cp -r "$src/rtl" "$dir/src/"
  if ! plant "$dir/src/$file" "$line" "$old" "$new"; then
    record gone "$test" "line not found in $file"
  elif [ -n "${proved[$id]:-}" ]; then
    prove
  else
    cp -rp "$src/dv" "$dir/src/"
    mutant
  fi
  give
}

launch() {
  while IFS=$'\t' read -r -a fields; do
    take
    row "${fields[@]}" &
  done
}

# =============================================================================
# Run and report
# =============================================================================

# proofs first, as they take longest
launch < <(pick "")
for tb in $(cut -d: -f1 <<< "$tests" | sort -u); do
  take
  echo "baseline: building $tb"
  baseline "$tb" &
done
launch < <(pick !)
wait
exec 7>&-
rm -f "$tokens"

# baselines
base_fail=0
for test in $tests; do
  result=$(cat "$base/$test.result" 2> /dev/null || echo "no result")
  echo "baseline: $test $result"
  [ "$result" = pass ] || base_fail=1
done

# rows and summary
declare -A count=()
for id in $(cut -f1 <<< "$rows"); do
  [ -f "$build/$id/result" ] || { printf '%-5s no result\n' "$id" && continue; }
  IFS=$'\t' read -r _ verdict test seconds reason < "$build/$id/result"
  [ "$verdict" != proved ] || reason=${proved[$id]:0:110}
  if [ "$verdict" = survived ] && [ -n "${waived[$id]:-}" ]; then
    verdict=waived reason=${waived[$id]:0:110}
  fi
  count[$verdict]=$(( ${count[$verdict]:-0} + 1 ))
  printf '%-5s %-12s %-26s %5ss  %s\n' "$id" "$verdict" "$test" "$seconds" "$reason"
done

other=$(( $(wc -l <<< "$rows") - ${count[killed]:-0} - ${count[proved]:-0} -
  ${count[survived]:-0} - ${count[waived]:-0} ))
echo "${count[killed]:-0} killed, ${count[proved]:-0} proved equivalent," \
  "${count[survived]:-0} survived, ${count[waived]:-0} waived, $other without a verdict" \
  "in $(( $(date +%s) - start_all ))s"
[ $base_fail -eq 0 ] || fail "a baseline test does not pass"
[ "${count[survived]:-0}" -eq 0 ] && [ $other -eq 0 ]
