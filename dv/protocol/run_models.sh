#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
models=$root/dv/protocol
build=$root/build/protocol
threads=${MODEL_THREADS:-2}
jobs=${MODEL_JOBS:-2}
limit=${MODEL_TIME_LIMIT:-300}

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL: $tool not found" >&2
    exit 1
  fi
done
mkdir -p "$build"

# RUNS
# name | model | constant overrides | expected verdict
# A variant turns one rule off in its copy and must fail the way it names, which shows
# that the rule is needed.
runs=(
  "proto_multicast|uk_protocol||pass"
  "proto_unicast|uk_protocol|NUM_DEST=1 MAX_UNICAST=3 MAX_MULTICAST=0 MAX_INDEX=3 MAX_FAULT=2 MAX_EARLY=1|pass"
  "proto_window|uk_protocol|MAX_UNICAST=4 MAX_MULTICAST=0 MAX_INDEX=4 MAX_LOSS=0|pass"
  "proto_seq3|uk_protocol|UNI_VALUES=8 NUM_DEST=1 MAX_UNICAST=5 MAX_MULTICAST=0 MAX_INDEX=5 MAX_FAULT=2 MAX_LOSS=0|deadlock"
  "proto_gen1|uk_protocol|GEN_VALUES=2 MAX_UNICAST=1 MAX_MULTICAST=1 MAX_INDEX=2 MAX_FAULT=2 MAX_LOSS=0 MAX_EARLY=1|packet delivered twice or out of order"
  "proto_no_gen_check|uk_protocol|RULE_GEN_CHECK=false MAX_UNICAST=1 MAX_MULTICAST=1 MAX_INDEX=2 MAX_LOSS=0 MAX_EARLY=1|packet delivered twice or out of order"
  "proto_no_resync_on_resend|uk_protocol|RULE_RESYNC_ON_RESEND=false NUM_DEST=1 MAX_UNICAST=2 MAX_MULTICAST=0 MAX_INDEX=2 MAX_FAULT=2|liveness property \"every packet settles\" violated"
  "proto_no_resync_copy|uk_protocol|RULE_RESYNC_COPY=false MAX_UNICAST=0 MAX_INDEX=2|deadlock"
  "proto_retry_younger|uk_protocol|RULE_RETRY_OLDEST=false NUM_DEST=1 MAX_UNICAST=3 MAX_MULTICAST=0 MAX_INDEX=3|liveness property \"every packet settles\" violated"
  "proto_mc_values2|uk_protocol|MC_VALUES=2 MAX_UNICAST=0 MAX_MULTICAST=3 MAX_INDEX=3 MAX_FAULT=0 MAX_LOSS=0|deadlock"
  "pipe_multicast|uk_ni_tx_pipe||pass"
  "pipe_unicast|uk_ni_tx_pipe|MAX_MULTICAST=0 MAX_PER_DEST=2|pass"
  "pipe_no_slot_x|uk_ni_tx_pipe|BYPASS_SLOT_X=false MAX_MULTICAST=0 MAX_PER_DEST=2|slot allocated twice"
  "pipe_no_slot_w|uk_ni_tx_pipe|BYPASS_SLOT_W=false MAX_MULTICAST=0 MAX_PER_DEST=2|slot allocated twice"
  "pipe_timer_ack_no_slot_x|uk_ni_tx_pipe|BYPASS_SLOT_X=false NUM_DEST=1 MAX_PER_DEST=1 MAX_MULTICAST=0 MAX_BUMP=0|written back over a change it did not see"
  "pipe_timer_ack_no_slot_w|uk_ni_tx_pipe|BYPASS_SLOT_W=false NUM_DEST=1 MAX_PER_DEST=1 MAX_MULTICAST=0 MAX_BUMP=0|written back over a change it did not see"
  "pipe_bump_no_slot_x|uk_ni_tx_pipe|BYPASS_SLOT_X=false NUM_DEST=1 MAX_PER_DEST=1 MAX_MULTICAST=0 MAX_EXPIRY=0|every stale copy is queued for resend"
  "pipe_bump_no_slot_w|uk_ni_tx_pipe|BYPASS_SLOT_W=false NUM_DEST=1 MAX_PER_DEST=1 MAX_MULTICAST=0 MAX_EXPIRY=0|every stale copy is queued for resend"
  "pipe_mc_ack_no_slot_x|uk_ni_tx_pipe|BYPASS_SLOT_X=false MAX_PER_DEST=0 MAX_BUMP=0 MAX_EXPIRY=0|written back over a change it did not see"
  "pipe_mc_ack_no_slot_w|uk_ni_tx_pipe|BYPASS_SLOT_W=false MAX_PER_DEST=0 MAX_BUMP=0 MAX_EXPIRY=0|written back over a change it did not see"
  "pipe_no_uni_x|uk_ni_tx_pipe|BYPASS_UNI_X=false MAX_MULTICAST=0 MAX_PER_DEST=2|sequence number reused or skipped"
  "pipe_no_uni_w|uk_ni_tx_pipe|BYPASS_UNI_W=false MAX_MULTICAST=0 MAX_PER_DEST=2|sequence number reused or skipped"
  "pipe_no_mirror_x|uk_ni_tx_pipe|BYPASS_MIRROR_X=false|multicast number equal to a member's last number"
  "pipe_no_mirror_w|uk_ni_tx_pipe|BYPASS_MIRROR_W=false|multicast number equal to a member's last number"
  "ls_three|uk_ls_protocol|START_LIVE=3 EPOCHS=1 MAX_READMIT=0 MAX_RESTART=0|pass"
  "ls_three_data|uk_ls_protocol|START_LIVE=3 FAULT_STALL=false FAULT_MUTE=false MAX_READMIT=0 MAX_RESTART=0|pass"
  "ls_two|uk_ls_protocol|START_LIVE=2 MAX_READMIT=0 MAX_RESTART=0|pass"
  "ls_readmit|uk_ls_protocol|START_LIVE=2 EPOCHS=1 BEATS=1 FAULT_LOST=false FAULT_INSERT=false FAULT_STALL=false|pass"
  "ls_readmit_stall|uk_ls_protocol|START_LIVE=2 EPOCHS=1 BEATS=1 FAULT_LOST=false FAULT_INSERT=false FAULT_CORRUPT=false|pass"
  "ls_release3|uk_ls_protocol|START_LIVE=2 BEATS=3 EPOCHS=1 MAX_READMIT=0 MAX_RESTART=0|pass"
  "ls_no_cancel|uk_ls_protocol|RULE_CANCEL=false START_LIVE=2 EPOCHS=1 BEATS=1 FAULT_LOST=false FAULT_INSERT=false FAULT_STALL=false|request seen after the handshake ended"
  "ls_no_start_align|uk_ls_protocol|RULE_START_ALIGN=false START_LIVE=2 MAX_READMIT=0 MAX_RESTART=0|split without a new fault"
  "ls_no_restart_resync|uk_ls_protocol|RULE_RESTART_RESYNC=false START_LIVE=2 EPOCHS=1 BEATS=1 FAULT_LOST=false FAULT_INSERT=false FAULT_STALL=false|restart stopped with two usable replicas"
  "ls_no_flush|uk_ls_protocol|RULE_FLUSH_ON_REQUEST=false START_LIVE=2 MAX_READMIT=0 MAX_RESTART=0|beat sent before a restore was voted"
  "ls_no_hold|uk_ls_protocol|RULE_HOLD_AFTER_ACK=false START_LIVE=2 MAX_READMIT=0 MAX_RESTART=0|split without a new fault"
  "ls_no_resync_retry|uk_ls_protocol|RULE_RESYNC_RETRY=false START_LIVE=2 EPOCHS=1 BEATS=1 FAULT_LOST=false FAULT_INSERT=false FAULT_CORRUPT=false|replica retired for a stalled resync source"
  "ls_no_lone_dissent|uk_ls_protocol|RULE_LONE_HEAD_DISSENT=false START_LIVE=3 EPOCHS=1 MAX_READMIT=0 MAX_RESTART=0|invariant \"one fault in three replicas is masked\""
  "ls_pipe|uk_ls_epoch_pipe||pass"
  "ls_pipe_no_hold_release|uk_ls_epoch_pipe|HOLD_RELEASE_ON_MISMATCH=false|beat released after a diverged replay"
  "ls_pipe_no_marker_hold|uk_ls_epoch_pipe|MARKER_AFTER_MISMATCH=false|commit of an epoch whose replay diverged"
)

# MODEL_ONLY=ls_ runs only the runs whose name starts with it
if [ -n "${MODEL_ONLY:-}" ]; then
  selected=()
  for entry in "${runs[@]}"; do
    if [[ "$entry" == "$MODEL_ONLY"* ]]; then
      selected+=("$entry")
    fi
  done
  if [ "${#selected[@]}" = 0 ]; then
    echo "FAIL: no run starts with $MODEL_ONLY" >&2
    exit 1
  fi
  runs=("${selected[@]}")
fi

failures=0

# GENERATE
ready=()
for entry in "${runs[@]}"; do
  IFS='|' read -r name model overrides expected <<<"$entry"
  work=$build/$name.m
  cp "$models/$model.m" "$work"
  rm -f "$build/$name"

  # Each override must replace exactly one constant
  for pair in $overrides; do
    key=${pair%%=*}
    value=${pair#*=}
    if [ "$(grep -c "^  $key: " "$work")" != 1 ]; then
      echo "FAIL: $name: constant $key not found once in $model.m" >&2
      failures=$((failures + 1))
      continue 2
    fi
    sed -i "s/^\(  $key: \)[A-Za-z0-9_]*;/\1$value;/" "$work"
  done

  if ! rumur --quiet --threads "$threads" --deadlock-detection stuck \
      --output "$build/$name.c" "$work" >"$build/$name.gen.log" 2>&1; then
    echo "FAIL: $name: rumur could not generate the verifier" >&2
    cat "$build/$name.gen.log" >&2
    failures=$((failures + 1))
    continue
  fi
  ready+=("$name")
done

# BUILD
printf '%s\n' "${ready[@]}" | xargs -P "$jobs" -I{} \
  sh -c 'cc -O2 -mcx16 -o "$1/$2" "$1/$2.c" -lpthread >"$1/$2.cc.log" 2>&1' sh "$build" {} || true

# RUN
printf '%-26s %-8s %10s %8s  %s\n' run verdict states seconds detail
for entry in "${runs[@]}"; do
  IFS='|' read -r name model overrides expected <<<"$entry"
  if [ ! -f "$build/$name.c" ]; then
    continue
  fi
  if [ ! -x "$build/$name" ]; then
    echo "FAIL: $name: verifier did not compile" >&2
    cat "$build/$name.cc.log" >&2
    failures=$((failures + 1))
    continue
  fi

  start=$(date +%s)
  status=0
  timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  states=$(sed -n 's/^[[:space:]]*\([0-9]\+\) states, .*/\1/p' "$build/$name.log" | tail -1)
  if [ "$status" = 124 ]; then
    verdict=timeout
    detail="over ${limit} s"
  elif grep -q '^[[:space:]]*No error found\.' "$build/$name.log"; then
    verdict=pass
    detail=
  elif grep -q '^[[:space:]]*[0-9]\+ error(s) found' "$build/$name.log"; then
    verdict=error
    detail=$(grep -m1 -E '^[[:space:]]*(Assertion failed|invariant |liveness property |deadlock)' \
      "$build/$name.log" | sed 's/^[[:space:]]*//')
    if [ -z "$detail" ]; then
      detail="error line not recognized"
    fi
  else
    verdict=unknown
    detail="no verdict line (exit $status)"
  fi

  ok=no
  if [ "$expected" = pass ] && [ "$verdict" = pass ]; then
    ok=yes
  elif [ "$expected" != pass ] && [ "$verdict" = error ] && [[ "$detail" == *"$expected"* ]] &&
      [[ "$detail" != *"not recognized"* ]]; then
    ok=yes
  fi
  if [ "$ok" = no ]; then
    failures=$((failures + 1))
    detail="UNEXPECTED, wanted: $expected; got: $detail"
  fi
  printf '%-26s %-8s %10s %8s  %s\n' "$name" "$verdict" "${states:--}" "$seconds" "$detail"
done

if [ "$failures" != 0 ]; then
  echo "FAIL: $failures run(s) did not end with their expected verdict" >&2
  exit 1
fi
echo "PASS: every run ended with its expected verdict"
