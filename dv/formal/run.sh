#!/usr/bin/env bash
# =============================================================================
# run.sh : prove the block checkers with SymbiYosys
# =============================================================================
set -euo pipefail

build_dir=${1:?usage: run.sh BUILD_DIR}
formal_dir=$(cd "$(dirname "$0")" && pwd)
time_limit=${FORMAL_TIME_LIMIT:-240}
jobs=${FORMAL_JOBS:-2}
mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)

command -v sby >/dev/null || { echo "FAIL sby not found"; exit 1; }

blocks=(hwd_fifo hwd_rr_arb hwd_credit_tx hwd_credit_rx hwd_trk_pick hwd_axi_bank_q)

# snoop engine and tracker slice, read at small size
blocks+=(hwd_snoop_eng hwd_trk_slice)

# The port order and victim buffer proofs take longest, so they start first.
blocks=(hwd_axi_port hwd_victim_buf "${blocks[@]}")

# one sby run per task, a bounded one naming its depth
prove() {
  local block=$1 task=$2 depth=$3
  local name=${block#hwd_}_$task
  local start status=0 verdict
  start=$(date +%s)
  # A task gets its own prefix folder, because sby keeps one status database
  # per prefix and tasks running side by side would share it.
  (cd "$formal_dir" && timeout "$time_limit" \
     sby -f --prefix "$build_dir/$name/${block#hwd_}" "$block.sby" "$task") \
     >"$build_dir/$name.log" 2>&1 || status=$?
  verdict=$(cut -d' ' -f1 "$build_dir/$name/$name/status" 2>/dev/null || echo NONE)
  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: timeout after $time_limit s" >"$build_dir/$name.result"
  elif [ "$status" -ne 0 ] || [ "$verdict" != PASS ]; then
    echo "FAIL $name: $verdict, see $build_dir/$name.log" >"$build_dir/$name.result"
  elif [ -n "$depth" ]; then
    echo "PASS $name to depth $depth in $(( $(date +%s) - start )) s" >"$build_dir/$name.result"
  else
    echo "PASS $name in $(( $(date +%s) - start )) s" >"$build_dir/$name.result"
  fi
}

names=()
for block in "${blocks[@]}"; do
  tasks=$(cd "$formal_dir" && sby --dumptasks "$block.sby" 2>/dev/null) || tasks=
  # A block proves unbounded, or checks to the depth its file states.
  depth=
  if grep -qx 'mode bmc' "$formal_dir/$block.sby"; then
    depth=$(sed -n 's/^depth \([0-9][0-9]*\)$/\1/p' "$formal_dir/$block.sby")
  fi
  if [ -z "$tasks" ] || { ! grep -qx 'mode prove' "$formal_dir/$block.sby" && [ -z "$depth" ]; }; then
    names+=("${block#hwd_}")
    echo "FAIL ${block#hwd_}: $block.sby has no tasks, or neither proves nor states a depth" \
      >"$build_dir/${block#hwd_}.result"
    continue
  fi
  for task in $tasks; do
    names+=("${block#hwd_}_$task")
    rm -f "$build_dir/${block#hwd_}_$task.result"
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n || true
    done
    prove "$block" "$task" "$depth" &
  done
done
wait

failed=0
for name in "${names[@]}"; do
  if [ -f "$build_dir/$name.result" ]; then
    cat "$build_dir/$name.result"
    grep -q '^PASS' "$build_dir/$name.result" || failed=$((failed + 1))
  else
    echo "FAIL $name: no result"
    failed=$((failed + 1))
  fi
done

echo "$(( ${#names[@]} - failed )) passed, $failed failed"
[ "$failed" -eq 0 ] && [ "${#names[@]}" -gt 0 ]
