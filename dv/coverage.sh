#!/usr/bin/env bash
# =============================================================================
# coverage.sh : RTL code and functional coverage of the top-level tests
# =============================================================================

set -u

build="${1:-build/coverage}"
root="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
export HWD_ROOT="${HWD_ROOT:-$root}"
list="$root/dv/tests/tests.txt"
start_s="$(date +%s)"

# Line and branch coverage of the RTL must each reach this figure.
min_pct=90

# Data of an instrumented make test run is read from HWD_COVERAGE_FROM when
# its stamp matches the sources and options. Otherwise the tests run here.
kinds="${HWD_COVERAGE_KINDS:---coverage-line --coverage-user}"
from="${HWD_COVERAGE_FROM:-}"

mkdir -p "$build"
build="$(cd "$build" && pwd)"
summary="$build/summary.txt"
rm -f "$summary" "$build/merged.dat"
rm -rf "$build/annotated"

for tool in verilator_coverage gawk sha256sum; do
  if ! command -v "$tool" > /dev/null; then
    echo "$tool not found"
    exit 1
  fi
done

# =============================================================================
# Exclusions
# =============================================================================

# Cover points that no test can hit, one per line: the point name, a tab and
# the reason. An excluded point is still reported with its count.
excluded=$(cat <<'EOF'
EOF
)

# =============================================================================
# Test data
# =============================================================================

stamp="$(HWD_TEST_COVERAGE="$kinds" HWD_TEST_STAMP_ONLY=1 bash "$root/dv/run_tests.sh" "$build")"
tests_rc=0
data=""
if [ -n "$from" ] && [ -f "$from/cov/stamp" ] &&
   [ "$(head -n 1 "$from/cov/stamp")" = "$stamp" ]; then
  data="$from"
  echo "coverage data of the test run in $from"
else
  [ -n "$from" ] && echo "no current coverage data in $from, the tests run here"
  data="$build"
  # Instrumentation slows every test, so the wall-clock limit is raised.
  HWD_TEST_COVERAGE="$kinds" \
  HWD_TEST_TIMEOUT="${HWD_TEST_TIMEOUT:-1200}" \
  HWD_TEST_JOBS="${HWD_TEST_JOBS:-2}" \
  HWD_BUILD_JOBS="${HWD_BUILD_JOBS:-2}" \
    nice -n 10 bash "$root/dv/run_tests.sh" "$build" | tee "$build/tests.summary"
  tests_rc=${PIPESTATUS[0]}
  if [ "$(head -n 1 "$build/cov/stamp" 2> /dev/null)" != "$stamp" ]; then
    echo "the test run wrote no stamp for these sources"
    tests_rc=1
  fi
fi

# A test that fails ends on the testbench's $fatal, and Verilator writes no
# coverage data on that path. The runs that failed as listed known issues are
# named in cov/known_issues, and each is reported as lacking. Any other
# missing file fails the run.
declare -A known_runs=()
if [ ! -f "$data/cov/known_issues" ]; then
  echo "the test run recorded no list of known issue runs"
  tests_rc=1
else
  while read -r name seed; do
    [ -n "$name" ] && known_runs["$name $seed"]=1
  done < "$data/cov/known_issues"
fi

dats=()
lacking=()
missing=0
while read -r name seed _; do
  case "$name" in ''|\#*) continue ;; esac
  dat="$data/cov/$name.$seed.dat"
  if [ -s "$dat" ]; then
    dats+=("$dat")
  elif [ -n "${known_runs[$name $seed]+set}" ]; then
    echo "no coverage data from $name seed $seed, which failed as a known issue"
    lacking+=("$name.$seed")
  else
    echo "no coverage data from $name seed $seed"
    missing=$((missing + 1))
  fi
done < "$list"

if [ "${#dats[@]}" -eq 0 ]; then
  echo "no coverage data written"
  exit 1
fi

# =============================================================================
# Merge and annotate
# =============================================================================

if ! nice -n 10 verilator_coverage --write "$build/merged.dat" "${dats[@]}" > "$build/merge.log" 2>&1 ||
   ! nice -n 10 verilator_coverage --annotate "$build/annotated" --annotate-all \
       "$build/merged.dat" > "$build/annotate.log" 2>&1; then
  cat "$build/merge.log" "$build/annotate.log" 2>/dev/null | tail -n 20
  echo "verilator_coverage failed"
  exit 1
fi

# =============================================================================
# Summary
# =============================================================================

# Each bank parameter gives its own copy of a module's points, so points are
# merged by source position (and cover points by name) before they are
# counted. Line points are Verilator's v_line points (statement blocks and
# case items), branch points its v_branch points (both arms of every if and
# of every conditional operator). A cover point counts the cycles in which
# its property held.
{
  echo "RTL code and functional coverage of the top-level test list"
  echo
  echo "tests with data    ${#dats[@]}"
  echo "known issue runs   ${#lacking[@]} without data${lacking[*]:+ (${lacking[*]})}"
  echo "coverage kinds     $kinds"
  echo "not measured       rtl/macros (macro models) and the testbench outside its cover modules"
  echo "line points        Verilator v_line points of rtl/ (blocks and case items)"
  echo "branch points      Verilator v_branch points of rtl/ (if and else arms, both arms of ?:)"
  echo "counting           once per source position, hit when any instance hit it"
  echo "floor              ${min_pct}% of line points and ${min_pct}% of branch points"
  echo
  LC_ALL=C gawk -v root="$HWD_ROOT/" -v tbroot="$root/" -v floor="$min_pct" \
                -v excluded="$excluded" '
    BEGIN {
      n = split(excluded, rows, "\n")
      for (i = 1; i <= n; i++) {
        if (rows[i] == "") continue
        split(rows[i], cols, "\t")
        waived[cols[1]] = cols[2]
      }
    }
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
      else if (index(file, tbroot) == 1) file = substr(file, length(tbroot) + 1)
      if (page ~ /^v_user\//) {
        if (file !~ /^(rtl|dv)\//) next
        point = comment SUBSEP file
        if (!(point in user)) { user[point] = 0; uorder[++nu] = point }
        user[point] += count
        next
      }
      if (file !~ /^rtl\// || file ~ /^rtl\/macros\//) next
      if (page ~ /^v_line\//) kind = "line"
      else if (page ~ /^v_branch\//) kind = "branch"
      else if (page ~ /^v_toggle\//) kind = "toggle"
      else next
      point = kind SUBSEP file SUBSEP line SUBSEP col SUBSEP comment
      if (!(point in hit)) { hit[point] = 0; total[kind, file]++; files[file] = 1 }
      if (count > 0 && !hit[point]) { hit[point] = 1; covered[kind, file]++ }
    }
    function pct(h, t) { return t ? sprintf("%5.1f%%", 100 * h / t) : "    -" }
    function row(name, lt, lh, bt, bh, tt, th) {
      printf "%-36s %6d %6d %7s %6d %6d %7s %8d %8d %7s\n", name, lt, lh, pct(lh, lt),
             bt, bh, pct(bh, bt), tt, th, pct(th, tt)
    }
    END {
      bad = 0
      printf "%-36s %6s %6s %7s %6s %6s %7s %8s %8s %7s\n", "file", "lines", "hit", "%",
             "branch", "hit", "%", "toggles", "hit", "%"
      nf = asorti(files, order)
      for (i = 1; i <= nf; i++) {
        f = order[i]
        lt = total["line", f] + 0; lh = covered["line", f] + 0
        bt = total["branch", f] + 0; bh = covered["branch", f] + 0
        tt = total["toggle", f] + 0; th = covered["toggle", f] + 0
        row(f, lt, lh, bt, bh, tt, th)
        alt += lt; alh += lh; abt += bt; abh += bh; att += tt; ath += th
      }
      print ""
      row("total", alt, alh, abt, abh, att, ath)
      print ""
      print "line and branch points not hit"
      PROCINFO["sorted_in"] = "@ind_str_asc"
      for (p in hit) {
        split(p, part, SUBSEP)
        if (!hit[p] && part[1] != "toggle") printf "  %-6s %s:%s %s\n", part[1], part[2], part[3], part[5]
      }
      print ""
      printf "%-44s %-30s %10s\n", "cover point", "file", "count"
      hits = 0; misses = 0; waives = 0
      for (i = 1; i <= nu; i++) {
        p = uorder[i]
        split(p, part, SUBSEP)
        note = ""
        if (user[p] > 0) hits++
        else if (part[1] in waived) { waives++; note = "  excluded: " waived[part[1]] }
        else { misses++; note = "  NOT HIT" }
        printf "%-44s %-30s %10d%s\n", part[1], part[2], user[p], note
      }
      print ""
      printf "cover points       %d hit, %d not hit, %d excluded, of %d\n", hits, misses, waives, nu
      printf "line coverage      %d of %d (%s)\n", alh, alt, pct(alh, alt)
      printf "branch coverage    %d of %d (%s)\n", abh, abt, pct(abh, abt)
      if (nf == 0 || alt == 0 || abt == 0) { print "no RTL line or branch points found"; bad = 1 }
      if (nu == 0) { print "no cover points found"; bad = 1 }
      if (misses > 0) { print "a cover point was never hit"; bad = 1 }
      if (alt && 100 * alh < floor * alt) { printf "line coverage below %d%%\n", floor; bad = 1 }
      if (abt && 100 * abh < floor * abt) { printf "branch coverage below %d%%\n", floor; bad = 1 }
      exit bad
    }' "$build/merged.dat"
} > "$summary"
awk_rc=$?

echo
cat "$summary"
echo
echo "annotated sources in $build/annotated"
echo "make coverage took $(( $(date +%s) - start_s )) s"

[ "$awk_rc" -eq 0 ] && [ "$tests_rc" -eq 0 ] && [ "$missing" -eq 0 ]
