#!/usr/bin/env bash
set -euo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${BUILD_DIR:-${BUILD:-${TMPDIR:-/tmp}}/model}
mkdir -p "$build_dir"

command -v rumur >/dev/null || { echo "FAIL model: rumur not installed"; exit 1; }

# name, source, constant overrides
runs=(
  "model_queue_msg_sq2|okn_queue_msg.m|"
  "model_queue_msg_sq3|okn_queue_msg.m|s/SQ_SIZE : 2;/SQ_SIZE : 3;/;s/NUM_CIDS : 3;/NUM_CIDS : 4;/;s/ALL_KINDS : true;/ALL_KINDS : false;/"
  "model_pipe_cycle|okn_pipe_cycle.m|"
  "model_pipe_stop|okn_pipe_cycle.m|s/FW_DELETE : false;/FW_DELETE : true;/;s/SQ_SIZE : 3;/SQ_SIZE : 2;/;s/CQ_SIZE : 3;/CQ_SIZE : 2;/"
  "model_pipe_regulated|okn_pipe_cycle.m|s/REGULATED : false;/REGULATED : true;/;s/SQ_SIZE : 3;/SQ_SIZE : 2;/;s/CQ_SIZE : 3;/CQ_SIZE : 2;/"
  "model_queue_msg_split|okn_queue_msg.m|s/SQ_SIZE : 2;/SQ_SIZE : 3;/;s/CQ_SIZE : 2;/CQ_SIZE : 3;/;s/NUM_CIDS : 3;/NUM_CIDS : 4;/;s/ALL_KINDS : true;/ALL_KINDS : false;/;s/PAGE_ENTRIES : 2;/PAGE_ENTRIES : 1;/"
  "model_queue_ram|okn_queue_ram.m|s/FW_RECREATE : true;/FW_RECREATE : false;/"
  "model_queue_ram_recreate|okn_queue_ram.m|s/RESET_CLEAR : true;/RESET_CLEAR : false;/;s/JUNK_MAX : SQ_SLOTS - 1;/JUNK_MAX : 0;/;s/STEP_MAX : 2;/STEP_MAX : 1;/;s/SHARED_ONLY : false;/SHARED_ONLY : true;/"
)

status=0
for run in "${runs[@]}"; do
  IFS='|' read -r name source overrides <<<"$run"
  sed -e "${overrides:-}" "$model_dir/$source" >"$build_dir/$name.m"
  rumur --quiet --deadlock-detection stuck --output "$build_dir/$name.c" "$build_dir/$name.m"
  gcc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread

  start=$(date +%s)
  if timeout 600 "$build_dir/$name" >"$build_dir/$name.log" 2>&1 \
    && grep -q "No error found" "$build_dir/$name.log"; then
    result=PASS
  else
    result=FAIL
    status=1
  fi
  states=$(grep -Eo '[0-9]+ states' "$build_dir/$name.log" | tail -1 || true)
  echo "$result $name: ${states:-no state count}, $(($(date +%s) - start)) s, log $build_dir/$name.log"
done
exit $status
