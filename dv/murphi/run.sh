#!/bin/sh
# Protocol model checks

set -u

ROOT=$(cd "$(dirname "$0")/../.." && pwd)
MODEL_DIR="$ROOT/dv/murphi"
BUILD_DIR=${MODEL_BUILD_DIR:-"$ROOT/build/murphi"}
TIME_LIMIT=${MODEL_TIME_LIMIT:-300}

passed=0
failed=0

pass() {
  echo "PASS $1"
  passed=$((passed + 1))
}

fail() {
  echo "FAIL $1: $2"
  failed=$((failed + 1))
}

# Stop at once when a tool is missing, because no check can run
for tool in rumur gcc timeout sed grep cmp; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL tools: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$BUILD_DIR" || {
  echo "FAIL tools: cannot create $BUILD_DIR"
  echo "0 passed, 1 failed"
  exit 1
}
echo "model checker: $(rumur --version 2>&1 | head -n 1)"
echo "time limit per run: ${TIME_LIMIT} s"

# check NAME MODEL EXPECT [EDIT]
# Build MODEL, with the sed expression EDIT applied to a copy, and run it.
# EXPECT is "clean" when the checker must find no error, or else the text
# of the error that the planted fault must produce.
check() {
  name=$1
  model=$2
  expect=$3
  edit=${4:-}
  source="$BUILD_DIR/$name.m"
  log="$BUILD_DIR/$name.log"

  # Copy the model and plant the fault
  if ! cp "$MODEL_DIR/$model" "$source"; then
    fail "$name" "cannot copy $model"
    return
  fi
  if [ -n "$edit" ]; then
    if ! sed "$edit" "$MODEL_DIR/$model" > "$source"; then
      fail "$name" "sed failed"
      return
    fi
    if cmp -s "$source" "$MODEL_DIR/$model"; then
      fail "$name" "the edit matched nothing in $model"
      return
    fi
  fi

  # Generate and compile the verifier
  echo "$name: generating"
  if ! rumur --threads 1 --output "$BUILD_DIR/$name.c" "$source" > "$BUILD_DIR/$name.gen.log" 2>&1; then
    fail "$name" "rumur rejected the model, see $BUILD_DIR/$name.gen.log"
    return
  fi
  echo "$name: compiling"
  if ! gcc -O2 -mcx16 -o "$BUILD_DIR/$name" "$BUILD_DIR/$name.c" -lpthread > "$BUILD_DIR/$name.cc.log" 2>&1; then
    fail "$name" "compile failed, see $BUILD_DIR/$name.cc.log"
    return
  fi

  # Run the verifier under the time limit
  echo "$name: checking"
  start=$(date +%s)
  timeout "$TIME_LIMIT" "$BUILD_DIR/$name" > "$log" 2>&1
  status=$?
  seconds=$(( $(date +%s) - start ))
  summary=$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in" "$log" | tail -n 1 | sed 's/^[[:space:]]*//')
  echo "$name: ${summary:-no summary} (${seconds} s wall)"

  if [ "$status" -eq 124 ]; then
    fail "$name" "time limit of ${TIME_LIMIT} s reached"
    return
  fi
  if [ -z "$summary" ]; then
    fail "$name" "no result in $log (exit status $status)"
    return
  fi
  if [ "$expect" = clean ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found." "$log"; then
      pass "$name"
    else
      error=$(grep -A 2 "error trace for the error" "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
      fail "$name" "${error:-verifier exit status $status}"
    fi
  else
    if [ "$status" -eq 1 ] && grep -A 2 "error trace for the error" "$log" | grep -qF "$expect"; then
      echo "$name: counterexample found as expected ($expect)"
      pass "$name"
    else
      fail "$name" "expected the counterexample '$expect', see $log"
    fi
  fi
}

# Shipped models
check msg_data pb_msg.m clean
check msg_inst pb_msg.m clean 's/^  SCOPE : SCOPE_DATA;/  SCOPE : SCOPE_INST;/'
check msg_notice pb_msg.m clean 's/^  SCOPE : SCOPE_DATA;/  SCOPE : SCOPE_NOTICE;/'
check pipe pb_pipe.m clean

# Planted faults, each in a copy, must each be caught
check msg_no_victim_match pb_msg.m 'read returned stale data' \
  's/^  VICTIM_MATCH : true;/  VICTIM_MATCH : false;/'
check msg_no_home_owner_check pb_msg.m 'agent read stale data' \
  's/^  HOME_OWNER_CHECK : true;/  HOME_OWNER_CHECK : false;/'
check msg_cmo_released pb_msg.m 'every copy is current' \
  's/^  CMO_HOLD : HOLD_MSHR;/  CMO_HOLD : HOLD_NONE;/'
check msg_cmo_holds_tracker pb_msg.m 'outstanding work can progress' \
  's/^  CMO_HOLD : HOLD_MSHR;/  CMO_HOLD : HOLD_TRACKER;/'
check msg_unordered_iqueue pb_msg.m 'every L1-I copy is covered' \
  's/^  ORDERED_IQUEUE : true;/  ORDERED_IQUEUE : false;/;s/^  SCOPE : SCOPE_DATA;/  SCOPE : SCOPE_INST;/'
NOTICE_SCOPE='s/^  SCOPE : SCOPE_DATA;/  SCOPE : SCOPE_NOTICE;/'
check msg_notice_not_cancelled pb_msg.m 'every L1-I copy is covered' \
  "s/^  NOTICE_CANCEL : true;/  NOTICE_CANCEL : false;/;$NOTICE_SCOPE"
check msg_notice_at_decision pb_msg.m 'every L1-I copy is covered' \
  "s/^  NOTICE_AT_ARRIVAL : true;/  NOTICE_AT_ARRIVAL : false;/;$NOTICE_SCOPE"
check msg_promotion_unordered pb_msg.m 'every L1-I copy is covered' \
  "s/^  PROMOTION_NOTICE_ORDERED : true;/  PROMOTION_NOTICE_ORDERED : false;/;$NOTICE_SCOPE"
check msg_promoted_skipped pb_msg.m 'claimed fetch sent as demand after its promotion' \
  "s/^  PROMOTED_NEVER_SKIPPED : true;/  PROMOTED_NEVER_SKIPPED : false;/;$NOTICE_SCOPE"
check msg_skip_frees_claim pb_msg.m 'outstanding work can progress' \
  "s/^  SKIP_CLAIMED_DROPS : true;/  SKIP_CLAIMED_DROPS : false;/;$NOTICE_SCOPE"
check msg_svb_bit_cleared pb_msg.m 'every L1-I copy is covered' \
  "s/^  SVB_BIT_KEPT : true;/  SVB_BIT_KEPT : false;/;$NOTICE_SCOPE"
check msg_retry_names_victim pb_msg.m 'every L1-I copy is covered' \
  "s/^  RETRY_NAMES_VICTIM : false;/  RETRY_NAMES_VICTIM : true;/;$NOTICE_SCOPE"
check pipe_no_match_ahead pb_pipe.m 'one MSHR per line' \
  's/^  MATCH_AHEAD : true;/  MATCH_AHEAD : false;/'
check pipe_no_tracker_ahead pb_pipe.m 'core answer with no tracker waiting' \
  's/^    if MATCH_AHEAD & stage_t3.valid & stage_t3.allocated then/    if MATCH_AHEAD \& stage_t3.valid \& stage_t3.allocated \& !stage_t3.tracker then/'
check pipe_prefetch_no_ahead pb_pipe.m 'directory records every copy' \
  's/^    if MATCH_AHEAD & stage_t3.valid & stage_t3.allocated then/    if MATCH_AHEAD \& stage_t3.valid \& stage_t3.allocated \& stage_t2.kind != OP_PREFETCH then/'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
