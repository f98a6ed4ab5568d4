#!/usr/bin/env bash
# =============================================================================
# run.sh  Check the rumur protocol models
# =============================================================================
set -euo pipefail

build_dir=${1:?usage: run.sh BUILD_DIR}
model_dir=$(cd "$(dirname "$0")" && pwd)
time_limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$build_dir"

command -v rumur >/dev/null || { echo "rumur not found (apt package rumur)"; exit 1; }

# Model, scope name and constant overrides
# The message model is checked in four scopes, each adding one flow to the
# common ones, because any two of them together run past the time limit.
# Ownership reads also run past it with two writes, so that scope has one.
runs=(
  "hwd_msg  rdcurr  SCOPE_FLUSH:false    SCOPE_OWN_READ:false SCOPE_BAD_GO:false"
  "hwd_msg  flush   SCOPE_RD_CURR:false  SCOPE_OWN_READ:false SCOPE_BAD_GO:false"
  "hwd_msg  own     SCOPE_RD_CURR:false  SCOPE_FLUSH:false    SCOPE_BAD_GO:false WRITE_BUDGET:1"
  "hwd_msg  bad_go  SCOPE_RD_CURR:false  SCOPE_FLUSH:false    SCOPE_OWN_READ:false"
  "hwd_pipe base"
)

failed=0
for run in "${runs[@]}"; do
  read -r model scope overrides <<<"$run"
  name="${model}_${scope}"
  source_file="$build_dir/$name.m"
  cp "$model_dir/$model.m" "$source_file"
  for override in $overrides; do
    sed -i "s/^\(  ${override%%:*} *: \).*;/\1${override#*:};/" "$source_file"
  done

  echo "=== $name"
  rumur --threads "$threads" --set-capacity 1000000000 --pack-state off \
        --output "$build_dir/$name.c" "$source_file"
  cc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread

  start=$(date +%s)
  status=0
  timeout "$time_limit" "$build_dir/$name" >"$build_dir/$name.log" 2>&1 || status=$?
  elapsed=$(( $(date +%s) - start ))
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$build_dir/$name.log" | tail -1 || true)

  if [ "$status" -eq 124 ]; then
    echo "FAIL $name: timeout after ${time_limit} s"
    failed=$((failed + 1))
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$build_dir/$name.log"; then
    echo "FAIL $name: see $build_dir/$name.log"
    grep -m3 -E "failed|error" "$build_dir/$name.log" || true
    failed=$((failed + 1))
  else
    echo "PASS $name: $states in ${elapsed} s"
  fi
done

echo "$(( ${#runs[@]} - failed )) passed, $failed failed"
[ "$failed" -eq 0 ]
