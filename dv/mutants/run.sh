#!/usr/bin/env bash
# =============================================================================
# run.sh : plant each mutant in a copy of the RTL and run its test
# =============================================================================
set -u

build=${1:?build folder}
shift
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
jobs=$(nproc)
timeout_s=${HWD_MUTANT_TIMEOUT:-600}

mkdir -p "$build"
build=$(cd "$build" && pwd)

# =============================================================================
# Source copy
# =============================================================================

# Every run works on one snapshot, so edits in the tree during a run do not
# mix into the baseline or the mutants. The baseline and every mutant are
# built from the same folder, because Verilator writes source paths into the
# generated C++ and a new path would change every file.
base=$build/base/src
work=$build/work/src
rm -rf "$base" "$work"
mkdir -p "$base" "$work"
cp -r "$root/rtl" "$root/dv" "$base/"
cp -r "$base/rtl" "$base/dv" "$work/"

# =============================================================================
# Builds
# =============================================================================

# The top testbench is verilated into a scratch folder, and only the C++
# files that differ from the baseline replace the baseline's copies. Make then
# recompiles just those, which cuts a mutant build from minutes to seconds.
verilate_top() {
  local src=$1 out=$2
  HWD_ROOT=$src verilator --cc --exe --main --timing --assert \
    -Wno-fatal -Wno-lint -Wno-style \
    --top-module hwd_tb_top -Mdir "$out" -o Vhwd_tb \
    -CFLAGS -O2 --output-split 20000 --output-split-cfuncs 2000 \
    --x-assign unique --x-initial unique \
    -f "$src/rtl/macros.f" -f "$src/rtl/hwd_dcoh.f" \
    +incdir+"$src/dv/tb" \
    "$src/dv/tb/hwd_tb_pkg.sv" \
    "$src/dv/tb/hwd_tb_axi.sv" \
    "$src/dv/tb/hwd_tb_host.sv" \
    "$src/dv/tb/hwd_tb_top.sv" \
    "$src/dv/ref/hwd_ref.c"
}

build_top() {
  local src=$1 out=$2 log=$3
  if [ ! -d "$build/base/top" ]; then
    rm -rf "$out"
    verilate_top "$src" "$out" > "$log" 2>&1 &&
      make -C "$out" -f Vhwd_tb_top.mk -j "$jobs" >> "$log" 2>&1
    return
  fi
  rm -rf "$out" "$out.new"
  cp -a "$build/base/top" "$out"
  verilate_top "$src" "$out.new" > "$log" 2>&1 || return 1
  local file
  for file in "$out.new"/*; do
    cmp -s "$file" "$out/$(basename "$file")" || cp "$file" "$out/"
  done
  rm -rf "$out.new"
  make -C "$out" -f Vhwd_tb_top.mk -j "$jobs" >> "$log" 2>&1
}

# unit testbenches take the unit folder and the shared package and cells
build_unit() {
  local src=$1 unit=$2 out=$3 log=$4
  local top
  top=$(basename "$src/dv/unit/$unit"/hwd_*_tb.sv .sv)
  rm -rf "$out"
  mkdir -p "$out"
  {
    sed -e "s|\${HWD_ROOT}|$src|g" "$src/rtl/hwd_dcoh.f" |
      grep -E '^\+incdir|/rtl/(pkg|common)/'
    ls "$src/rtl/$unit"/*_pkg.sv 2> /dev/null
    ls "$src/rtl/$unit"/*.sv | grep -v '_pkg\.sv$'
  } > "$out/files.f"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    -CFLAGS -O2 --build-jobs "$jobs" --top-module "$top" -Mdir "$out" -o sim \
    -f "$out/files.f" "$src/dv/unit/$unit/$top.sv" > "$log" 2>&1
}

build_for() {
  local src=$1 unit=$2 out=$3 log=$4
  if [ "$unit" = top ]; then
    build_top "$src" "$out" "$log"
  else
    build_unit "$src" "$unit" "$out" "$log"
  fi
}

# =============================================================================
# Test run
# =============================================================================

# A test passes on the same terms as in the project's own runners: exit code
# 0, its PASS line and no error message. A wall-clock timeout is reported on
# its own.
run_test() {
  local out=$1 unit=$2 name=$3 seed=$4 log=$5
  local args=""
  if [ "$unit" = top ]; then
    args=$(awk -v n="$name" -v s="$seed" '$1 == n && $2 == s { $1 = ""; $2 = ""; print }' \
      "$base/dv/tests/tests.txt")
    # shellcheck disable=SC2086
    timeout "$timeout_s" "$out/Vhwd_tb" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1
  else
    timeout "$timeout_s" "$out/sim" +TEST="$name" +SEED="$seed" > "$log" 2>&1
  fi
  local rc=$?
  if [ $rc -eq 124 ]; then
    echo timeout
  elif [ "$unit" = top ] && [ $rc -eq 0 ] && grep -qx "PASS $name" "$log" &&
    ! grep -q "%Error" "$log"; then
    echo pass
  elif [ "$unit" != top ] && [ $rc -eq 0 ] && grep -q "^PASS" "$log" &&
    ! grep -qiE "assertion|%Error|^FAIL" "$log"; then
    echo pass
  else
    echo fail
  fi
}

# =============================================================================
# Mutant table
# =============================================================================

rows=$(grep -v '^#' "$table" | tail -n +2)
if [ $# -gt 0 ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
fi
[ -n "$rows" ] || { echo "run: no mutant rows selected" >&2; exit 1; }

# A test that fails without any mutant can be stood in for by another one for
# a run, as in HWD_MUTANT_SUBST=top:coh_random:1=top:coh_random:2. The row in
# the table keeps its own test.
if [ -n "${HWD_MUTANT_SUBST:-}" ]; then
  echo "run: test ${HWD_MUTANT_SUBST%%=*} replaced by ${HWD_MUTANT_SUBST#*=}"
  rows=$(echo "$rows" | awk -F'\t' -v OFS='\t' -v from="${HWD_MUTANT_SUBST%%=*}" \
    -v to="${HWD_MUTANT_SUBST#*=}" '$7 == from { $7 = to } { print }')
fi

# =============================================================================
# Baseline
# =============================================================================

declare -A base_ok
for unit in $(echo "$rows" | cut -f7 | cut -d: -f1 | sort -u); do
  echo "baseline: building $unit"
  rm -rf "$build/base/$unit"
  if ! build_for "$work" "$unit" "$build/base/$unit" "$build/base/$unit.build.log"; then
    echo "run: baseline $unit does not build, see $build/base/$unit.build.log" >&2
    exit 1
  fi
done
for test in $(echo "$rows" | cut -f7 | sort -u); do
  IFS=: read -r unit name seed <<< "$test"
  result=$(run_test "$build/base/$unit" "$unit" "$name" "$seed" "$build/base/$unit.$name.$seed.log")
  base_ok[$test]=$result
  echo "baseline: $test $result"
done

# =============================================================================
# Mutants
# =============================================================================

killed=0
survived=0
other=0
while IFS=$'\t' read -r id file line old new unit test <&3; do
  IFS=: read -r tb name seed <<< "$test"
  out=$build/$id
  start=$(date +%s)
  if [ "${base_ok[$test]}" != pass ]; then
    echo "$id  not run    ($test fails without the mutant)"
    other=$((other + 1))
    continue
  fi

  rm -rf "$out" "$work/rtl"
  mkdir -p "$out"
  cp -r "$base/rtl" "$work/"

  # plant the fault on its line, or on the same text if the line moved
  if ! python3 - "$work/$file" "$line" "$old" "$new" << 'EOF'; then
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
    echo "$id  gone       (line not found in $file)"
    other=$((other + 1))
    continue
  fi

  if ! build_for "$work" "$tb" "$out/obj" "$out/build.log"; then
    echo "$id  build error (see $out/build.log)"
    other=$((other + 1))
    continue
  fi

  result=$(run_test "$out/obj" "$tb" "$name" "$seed" "$out/test.log")
  seconds=$(( $(date +%s) - start ))
  reason=$(grep -m1 -E "^FAIL|%Error|assertion|TB ERROR|REF ERROR" "$out/test.log" | cut -c1-100)
  case $result in
    pass)
      survived=$((survived + 1))
      echo "$id  survived   $test ${seconds}s" ;;
    timeout)
      killed=$((killed + 1))
      echo "$id  killed     $test ${seconds}s (wall-clock timeout, no watchdog message)" ;;
    *)
      killed=$((killed + 1))
      echo "$id  killed     $test ${seconds}s ($reason)" ;;
  esac
  rm -rf "$out/obj"
done 3<<< "$rows"

[ $other -eq 0 ] || echo "$other not run, gone or not built"
echo "$killed killed, $survived survived"
