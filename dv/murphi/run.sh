#!/bin/sh
# =============================================================================
# run.sh
# Check the protocol models with rumur
# =============================================================================

set -u

out=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
retry="$here/nr_retry.m"
pipe="$here/nr_rsp_pipe.m"
status=0

if ! command -v rumur >/dev/null 2>&1; then
  echo "run.sh: rumur not found (apt package rumur)" >&2
  exit 1
fi
mkdir -p "$out" || exit 1

# -----------------------------------------------------------------------------
# Functions
# -----------------------------------------------------------------------------

# build NAME SOURCE [RUMUR_OPTION...]
build() {
  name=$1
  source=$2
  shift 2
  rumur --quiet --deadlock-detection stuck --threads 2 "$@" \
    --output "$out/$name.c" "$source" &&
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

# variant NAME SOURCE CONSTANT VALUE [CONSTANT VALUE...]
variant() {
  name=$1
  cp "$2" "$out/$name.m" || return 1
  shift 2
  while [ $# -ge 2 ]; do
    sed -i "s/^\(  $1 *: \)[^;]*;/\1$2;/" "$out/$name.m"
    grep -q "^  $1 *: $2;" "$out/$name.m" || return 1
    shift 2
  done
}

report() {
  explored=$(grep -s 'states,' "$out/$1.log" | sed 's/^[[:space:]]*//')
  printf '%-22s %-18s %s\n' "$1" "$2" "$explored"
  if [ "$2" = FAIL ]; then
    status=1
  fi
}

# A model passes when it finishes within five minutes with no error, which
# includes every cover property being hit.
pass() {
  timeout 300 "$out/$1" >"$out/$1.log" 2>&1
  if [ $? -eq 0 ] && grep -q 'No error found' "$out/$1.log"; then
    report "$1" pass
  else
    report "$1" FAIL
  fi
}

# A rule variant passes when the checker reports the given error.
expect() {
  timeout 300 "$out/$1" >"$out/$1.log" 2>&1
  if [ $? -ne 124 ] && grep -q 'error(s) found' "$out/$1.log" &&
    grep -q "$2" "$out/$1.log"; then
    report "$1" "fails as expected"
  else
    report "$1" FAIL
  fi
}

# -----------------------------------------------------------------------------
# Shipped rules
# -----------------------------------------------------------------------------

if build nr_retry "$retry"; then pass nr_retry; else report nr_retry FAIL; fi
if build nr_rsp_pipe "$pipe"; then pass nr_rsp_pipe; else report nr_rsp_pipe FAIL; fi

if variant retry_fatal "$retry" FATAL_NAK true FAULT_BUDGET 2 &&
  build retry_fatal "$out/retry_fatal.m"; then
  pass retry_fatal
else
  report retry_fatal FAIL
fi

# -----------------------------------------------------------------------------
# Rule variants that must fail
# -----------------------------------------------------------------------------

if variant retry_drop_rnr "$retry" PENDING_DROPS_RNR true FAULT_BUDGET 2 &&
  build retry_drop_rnr "$out/retry_drop_rnr.m"; then
  expect retry_drop_rnr 'retry counted without a fault'
else
  report retry_drop_rnr FAIL
fi

if variant retry_end_at_p "$retry" PENDING_RULE 1 FAULT_BUDGET 2 &&
  build retry_end_at_p "$out/retry_end_at_p.m"; then
  expect retry_end_at_p 'retry counted without a fault'
else
  report retry_end_at_p FAIL
fi

if variant retry_end_on_ack "$retry" PENDING_RULE 2 FAULT_BUDGET 2 &&
  build retry_end_on_ack "$out/retry_end_on_ack.m"; then
  expect retry_end_on_ack 'retry counted without a fault'
else
  report retry_end_on_ack FAIL
fi

if variant retry_rnr_timer "$retry" RNR_STOPS_TIMER false FAULT_BUDGET 2 &&
  build retry_rnr_timer "$out/retry_rnr_timer.m"; then
  expect retry_rnr_timer 'retry counted without a fault'
else
  report retry_rnr_timer FAIL
fi

if variant retry_rnr_naks "$retry" RNR_DROPS_NAKS false RNR_SETS_NAK_SENT false \
  FAULT_BUDGET 2 && build retry_rnr_naks "$out/retry_rnr_naks.m"; then
  expect retry_rnr_naks 'retry counted without a fault'
else
  report retry_rnr_naks FAIL
fi

# The first error found here is a new request read as a duplicate, so the
# search runs on past errors to reach the reissued Read.
if variant retry_wide_window "$retry" HALF_SPACE_LIMIT false FAULT_BUDGET 2 &&
  build retry_wide_window "$out/retry_wide_window.m" \
    --max-errors 1000000 --counterexample-trace off; then
  expect retry_wide_window 'reissued Read classed as out of sequence'
else
  report retry_wide_window FAIL
fi

if variant retry_rnr_drops_fatal "$retry" FATAL_NAK true RNR_DROPS_FATAL true \
  FAULT_BUDGET 2 && build retry_rnr_drops_fatal "$out/retry_rnr_drops_fatal.m"; then
  expect retry_rnr_drops_fatal 'retry counted after a fatal NAK arrived'
else
  report retry_rnr_drops_fatal FAIL
fi

if variant pipe_no_issue_hold "$pipe" ISSUE_WAITS_FOR_S2 false &&
  build pipe_no_issue_hold "$out/pipe_no_issue_hold.m"; then
  expect pipe_no_issue_hold 'slice RAM read and written in the same cycle'
else
  report pipe_no_issue_hold FAIL
fi

if variant pipe_no_s3_forward "$pipe" FORWARD_FROM_S3 false &&
  build pipe_no_s3_forward "$out/pipe_no_s3_forward.m"; then
  expect pipe_no_s3_forward 'differs from the sequential responder'
else
  report pipe_no_s3_forward FAIL
fi

if variant pipe_ack_before_write "$pipe" ACK_WAITS_FOR_WRITE false &&
  build pipe_ack_before_write "$out/pipe_ack_before_write.m"; then
  expect pipe_ack_before_write 'an ACK covers a payload write that failed'
else
  report pipe_ack_before_write FAIL
fi

exit $status
