#!/usr/bin/env bash
# =============================================================================
# coverage.sh : RTL code coverage of the top-level test list
# =============================================================================

set -u

build="${1:-build/coverage}"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export HWD_ROOT="${HWD_ROOT:-$root}"
list="$root/dv/tests/tests.txt"
known="$root/dv/tests/known_issues.txt"
start_s="$(date +%s)"

mkdir -p "$build"
build="$(cd "$build" && pwd)"
summary="$build/summary.txt"
rm -f "$summary" "$build/merged.dat"
rm -rf "$build/annotated"

for tool in verilator_coverage gawk; do
  if ! command -v "$tool" > /dev/null; then
    echo "$tool not found"
    exit 1
  fi
done

# -----------------------------------------------------------------------------
# Instrumented build and test run
# -----------------------------------------------------------------------------

# The testbench and the macro models are left uninstrumented. Only rtl/
# outside rtl/macros is measured.
cat > "$build/coverage.vlt" <<EOF
\`verilator_config
coverage_off -file "$root/dv/*"
coverage_off -file "$HWD_ROOT/rtl/macros/*"
EOF

kinds="${HWD_COVERAGE_KINDS:---coverage-line --coverage-toggle}"

# Instrumentation slows every test, so the wall-clock limit is raised.
HWD_TEST_COVERAGE="$kinds $build/coverage.vlt" \
HWD_TEST_TIMEOUT="${HWD_TEST_TIMEOUT:-1200}" \
HWD_TEST_JOBS="${HWD_TEST_JOBS:-2}" \
HWD_BUILD_JOBS="${HWD_BUILD_JOBS:-2}" \
  nice -n 10 bash "$root/dv/run_tests.sh" "$build" | tee "$build/tests.summary"
tests_rc=${PIPESTATUS[0]}

# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------

# A test that failed as a known issue may have written no data. Any other
# missing file fails the run.
dats=()
missing=0
while read -r name seed _; do
  case "$name" in ''|\#*) continue ;; esac
  dat="$build/cov/$name.$seed.dat"
  if [ -s "$dat" ]; then
    dats+=("$dat")
  elif grep -q "^$name " "$known" 2>/dev/null; then
    echo "no coverage data from $name seed $seed, a known issue"
  else
    echo "no coverage data from $name seed $seed"
    missing=$((missing + 1))
  fi
done < "$list"

if [ "${#dats[@]}" -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi

# -----------------------------------------------------------------------------
# Merge and annotate
# -----------------------------------------------------------------------------

if ! nice -n 10 verilator_coverage --write "$build/merged.dat" "${dats[@]}" > "$build/merge.log" 2>&1 ||
   ! nice -n 10 verilator_coverage --annotate "$build/annotated" --annotate-all \
       "$build/merged.dat" > "$build/annotate.log" 2>&1; then
  cat "$build/merge.log" "$build/annotate.log" 2>/dev/null | tail -n 20
  echo "verilator_coverage failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Summary per RTL file
# -----------------------------------------------------------------------------

# Each bank parameter gives its own copy of a module's points, so points
# are merged by source position before they are counted.
{
  echo "RTL code coverage of the top-level test list"
  echo
  echo "tests with data    ${#dats[@]}"
  echo "coverage kinds     $kinds"
  echo "not measured       rtl/macros (macro models) and dv/ (testbench)"
  echo "line points        Verilator line and branch points"
  echo "counting           once per source position, hit when any instance hit it"
  echo
  LC_ALL=C gawk -v root="$HWD_ROOT/" '
    /^C / {
      key = $0; sub(/^C '\''/, "", key); sub(/'\'' [0-9]+$/, "", key)
      count = $NF
      n = split(key, field, "\001")
      file = ""; line = ""; col = ""; page = ""; comment = ""
      for (i = 2; i <= n; i++) {
        split(field[i], kv, "\002")
        if (kv[1] == "f") file = kv[2]
        else if (kv[1] == "l") line = kv[2]
        else if (kv[1] == "n") col = kv[2]
        else if (kv[1] == "page") page = kv[2]
        else if (kv[1] == "o") comment = kv[2]
      }
      if (index(file, root) == 1) file = substr(file, length(root) + 1)
      if (file !~ /^rtl\// || file ~ /^rtl\/macros\//) next
      if (page ~ /^v_(line|branch)\//) kind = "line"
      else if (page ~ /^v_toggle\//) kind = "toggle"
      else next
      point = kind SUBSEP file SUBSEP line SUBSEP col SUBSEP comment
      if (!(point in hit)) { hit[point] = 0; total[kind, file]++; files[file] = 1 }
      if (count > 0 && !hit[point]) { hit[point] = 1; covered[kind, file]++ }
    }
    function pct(h, t) { return t ? sprintf("%5.1f%%", 100 * h / t) : "    -" }
    END {
      printf "%-36s %8s %8s %7s %9s %9s %7s\n", "file", "lines", "hit", "%", "toggles", "hit", "%"
      nf = asorti(files, order)
      for (i = 1; i <= nf; i++) {
        f = order[i]
        lt = total["line", f] + 0; lh = covered["line", f] + 0
        tt = total["toggle", f] + 0; th = covered["toggle", f] + 0
        printf "%-36s %8d %8d %7s %9d %9d %7s\n", f, lt, lh, pct(lh, lt), tt, th, pct(th, tt)
        unit = f; sub(/\/[^\/]*$/, "", unit)
        ult[unit] += lt; ulh[unit] += lh; utt[unit] += tt; uth[unit] += th
        alt += lt; alh += lh; att += tt; ath += th
      }
      print ""
      nu = asorti(ult, units)
      for (i = 1; i <= nu; i++) {
        u = units[i]
        printf "%-36s %8d %8d %7s %9d %9d %7s\n", u "/", ult[u], ulh[u], pct(ulh[u], ult[u]), utt[u], uth[u], pct(uth[u], utt[u])
      }
      print ""
      printf "%-36s %8d %8d %7s %9d %9d %7s\n", "total", alt, alh, pct(alh, alt), att, ath, pct(ath, att)
      if (nf == 0) exit 1
    }' "$build/merged.dat"
} > "$summary"
awk_rc=$?

echo
cat "$summary"
echo
echo "annotated sources in $build/annotated"
echo "make coverage took $(( $(date +%s) - start_s )) s"

if [ "$awk_rc" -ne 0 ]; then
  echo "no RTL coverage points found"
  exit 1
fi
[ "$tests_rc" -eq 0 ] && [ "$missing" -eq 0 ]
