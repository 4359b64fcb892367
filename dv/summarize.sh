#!/usr/bin/env bash
# =============================================================================
# summarize.sh : count test results, known failures apart
# =============================================================================
set -u
results_dir=$1
known_file=$2
shift 2

passed=0
failed=0
known=0
for run in "$@"; do
  result=$(cat "$results_dir/$run.result" 2>/dev/null || echo FAIL)
  if grep -qx "$run" "$known_file" 2>/dev/null; then
    echo "known failure ($result): $run"
    if [ "$result" = FAIL ]; then known=$((known + 1)); continue; fi
  fi
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    echo "FAILED: $run (log $results_dir/$run.log)"
    tail -n 5 "$results_dir/$run.log" 2>/dev/null | sed 's/^/    /'
  fi
done

grep -h -E "^(MEASURE|TARGET)" "$results_dir"/*.log 2>/dev/null | sort -u

echo "known failures: $known"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
