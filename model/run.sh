#!/usr/bin/env bash

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
only=${MODEL_ONLY:-}
failures=0

mkdir -p "$build" || exit 1
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done
echo "model: $(rumur --version), time limit ${limit} s, ${threads} threads"

fail() {
  echo "FAIL $1: $2"
  failures=$((failures + 1))
}

# check NAME SOURCE EXPECT [SED ...]
# EXPECT is "pass" or an extended regular expression for the message that
# the failing check must print.
check() {
  local name=$1 source=$2 expect=$3
  shift 3
  if [ -n "$only" ] && ! [[ $name =~ $only ]]; then
    return
  fi
  local model=$build/$name.m
  local log=$build/$name.log
  local edit

  cp "$here/$source" "$model" || { fail "$name" "cannot copy $source"; return; }
  for edit in "$@"; do
    local before
    before=$(cksum < "$model")
    sed -i "$edit" "$model"
    if [ "$(cksum < "$model")" = "$before" ]; then
      fail "$name" "edit does not apply: $edit"
      return
    fi
  done

  if ! rumur --deadlock-detection off --threads "$threads" \
      --output "$build/$name.c" "$model" > "$build/$name.rumur.log" 2>&1; then
    fail "$name" "rumur failed, see $build/$name.rumur.log"
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
      > "$build/$name.cc.log" 2>&1; then
    fail "$name" "compile failed, see $build/$name.cc.log"
    return
  fi

  local start end status
  start=$(date +%s.%N)
  timeout "$limit" "$build/$name" > "$log" 2>&1
  status=$?
  end=$(date +%s.%N)
  local wall
  wall=$(awk -v s="$start" -v e="$end" 'BEGIN { printf "%.1f", e - s }')

  if [ "$status" -eq 124 ]; then
    fail "$name" "time-out after ${limit} s"
    return
  fi

  local explored
  explored=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in [0-9]+s\.' "$log" | tail -n 1 |
    sed -E 's/^[[:space:]]*([0-9]+) states, [0-9]+ rules fired in ([0-9]+)s\./\1 states, checker \2 s/')
  if [ -z "$explored" ]; then
    fail "$name" "no state count in $log (exit $status)"
    return
  fi

  if [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found\.' "$log"; then
      echo "pass $name: $explored, wall ${wall} s"
    else
      fail "$name" "expected to pass, exit $status, see $log"
    fi
  else
    if [ "$status" -ne 0 ] && grep -q 'error(s) found\.' "$log" && grep -qE "$expect" "$log"; then
      echo "pass $name: fails as expected ($expect), $explored, wall ${wall} s"
    else
      fail "$name" "expected failure \"$expect\", exit $status, see $log"
    fi
  fi
}

# Deliberate test mutations follow. Each is applied by sed to a copy in the
# build directory, never to the models. The delivery copies also switch off
# features that their case does not need, to keep the liveness search short.
no_shrink='s/^rule "mpr shrink on idle"$/rule "mpr shrink on idle" false \&/'
no_single='s/^  rule "path fails"$/  rule "path fails" false \&/'
no_peer='s/^rule "peer dies"$/rule "peer dies" false \&/'
no_path="$no_single; $no_peer"
no_fault='s/^rule "placement write fails"$/rule "placement write fails" false \&/'
no_trim='s/^  rule "deliver request trimmed"$/  rule "deliver request trimmed" false \&/'
no_drop='s/^  rule "drop \(request\|reply\)"$/  rule "drop \1" false \&/'
no_cover='/^cover /,$d'
no_shrink_cover='/^cover "shrink with psn beyond new edge"$/,/^$/d'
no_peer_cover='/^cover "dead peer with data outstanding"$/,/^$/d'
no_one_path_cover='/^cover "one path failed with data outstanding"$/,/^$/d'
no_path_cover="$no_peer_cover; $no_one_path_cover"
no_fault_cover='/^cover "remote error after cumulative ack"$/,/^$/d'
no_trim_cover='/^cover "trimmed retransmission"$/,$d'
no_lost_cover='/^cover "last sack lost"$/,/^$/d'

# The mpr shrink triples the delivery model's states, so it runs in a
# configuration without fabric faults. Trims, path failures and the failed
# placement write have configurations of their own too, and the drops run
# with at most four psns open, to keep each run inside the time limit.
check delivery delivery.m pass 's/^  SPAN_LIMIT: 5;$/  SPAN_LIMIT: 4;/' \
  "$no_shrink" "$no_path" "$no_trim" "$no_fault" \
  "$no_shrink_cover" "$no_path_cover" "$no_fault_cover" "$no_trim_cover"
check delivery_trim delivery.m pass "$no_shrink" "$no_path" "$no_fault" "$no_drop" \
  "$no_shrink_cover" "$no_path_cover" "$no_fault_cover" "$no_lost_cover"
check delivery_shrink delivery.m pass 's/^  FAULT_LIMIT: 1;$/  FAULT_LIMIT: 0;/' \
  "$no_path" "$no_fault" "$no_path_cover" "$no_fault_cover" "$no_lost_cover" "$no_trim_cover"

# One path fails or both do, or a placement write fails, with no fabric fault.
check delivery_paths delivery.m pass 's/^  FAULT_LIMIT: 1;$/  FAULT_LIMIT: 0;/' \
  "$no_shrink" "$no_shrink_cover" "$no_lost_cover" "$no_trim_cover"
check tracker tracker.m pass

# With one block for two qps, a qp waits for the block that an idle qp holds.
check tracker_one_block tracker.m pass 's/^  BLOCKS: 2;$/  BLOCKS: 1;/'

# Not a mutation: the check that no delivered psn is retransmitted because
# its report was lost, which the protocol does not keep.
check delivery_lost_report delivery.m 'delivered psn retransmitted after its report was lost' \
  's/^  CHECK_LOST_REPORT: false;$/  CHECK_LOST_REPORT: true;/' \
  "$no_shrink" "$no_path" "$no_fault" "$no_trim" "$no_cover"

check mutation_no_probe delivery.m 'liveness property "quiescent or qp error" violated' \
  's/^  return req_cack != req_next | req_placed != req_next;$/  return req_cack != req_next;/' \
  "$no_shrink" "$no_path" "$no_fault" "$no_trim" "$no_cover"
check mutation_probe_not_counted delivery.m 'liveness property "quiescent or qp error" violated' \
  's/^    req_timeouts := req_timeouts + 1;$/    if req_cack != req_next then req_timeouts := req_timeouts + 1; end;/' \
  's/^  FAULT_LIMIT: 1;$/  FAULT_LIMIT: 0;/' "$no_shrink" "$no_single" "$no_fault" "$no_trim" "$no_cover"
check mutation_remote_error_by_attempt delivery.m 'remote error for a freed entry' \
  's/^  if message.kind = NACK_REMOTE then$/  if message.kind = NACK_REMOTE \& (before(p, req_cack) | req_sacked[p]) then error "remote error for a freed entry"; end;\n&/' \
  "$no_shrink" "$no_path" "$no_trim" "$no_cover"
check mutation_window_fields_by_sequence delivery.m 'requester edge within responder edge|psn at or beyond the responder edge' \
  's/^    newest := true;$/    newest := seq_newer(req_seq, message.seq);/' \
  "$no_path" "$no_fault" "$no_trim" "$no_cover"
check mutation_mask_kept_past_cack delivery.m 'pending mask within the run' \
  's/^    if before(b \* BLOCK, block_start(rsp_cack)) then$/    if false then/' \
  "$no_path" "$no_fault" "$no_trim" "$no_cover"
check mutation_sack_clears_mask delivery.m 'received psn never reported' \
  's/^        undefine rsp_pending\[block_of(base)\];$/        undefine rsp_pending;/' \
  "$no_shrink" "$no_path" "$no_fault" "$no_trim" "$no_cover"

check mutation_no_forwarding tracker.m 'entry owned by one psn|slot names its own entry|psn freed twice|frees an entry it does not own|commit copies out of order' \
  's/^  qp_ram: array \[qp_t\] of qp_state_t;$/&\n  stale: array [qp_t] of qp_state_t;/' \
  's/^        tracker_write();$/        stale := qp_ram;\n&/' \
  's/^    write_state := qp_ram\[write_operation.qp\];$/    write_state := stale[write_operation.qp];/'
check mutation_no_forwarding_sack tracker.m 'entry owned by one psn|slot names its own entry|psn freed twice|frees an entry it does not own' \
  's/^  qp_ram: array \[qp_t\] of qp_state_t;$/&\n  stale: array [qp_t] of qp_state_t;/' \
  's/^        tracker_write();$/        stale := qp_ram;\n&/' \
  's/^    write_state := qp_ram\[write_operation.qp\];$/&\n    if write_operation.kind = SACK then write_state := stale[write_operation.qp]; end;/'
check mutation_no_generation tracker.m 'retransmit write-back lands on another packet' \
  's/^  if entries\[e\].valid \& entries\[e\].generation = copy.generation then$/  if entries[e].valid then/'
check mutation_release_unconfirmed tracker.m 'release of a block in use' \
  's/^      copy.confirmed := sched_next\[r\] = sched_release\[r\] \& sched_has_block\[r\];$/      copy.confirmed := true;/'
check mutation_release_before_marker tracker.m 'commit copy after the error marker' \
  's/^    sched_error_event\[q\] := true;$/&\n    release_qp(q, state);/'

if [ "$failures" -ne 0 ]; then
  echo "model: $failures check(s) failed"
  exit 1
fi
echo "model: all checks passed"
