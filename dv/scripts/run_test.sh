#!/usr/bin/env bash
# ============================================================================
# run_test.sh : runs one test command and records its outcome
# ============================================================================
# usage: run_test.sh NAME RESULTS_DIR TIMEOUT_S command...
set -u
name=$1
results=$2
limit=$3
shift 3
mkdir -p "$results"
log="$results/$name.log"
timeout --kill-after=10 "$limit" "$@" >"$log" 2>&1
rc=$?
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  echo "TIMEOUT after ${limit}s" >>"$log"
fi
echo "$rc" >"$results/$name.rc"
exit 0
