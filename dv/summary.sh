#!/bin/sh
# =============================================================================
# summary.sh : test results against the known-issues list
# =============================================================================

known=$1
shift
passed=0
failed=0
unexpected=0
for result in "$@"; do
  name=$(basename "$result")
  test=${name%.*}
  if [ "$(cat "$result" 2>/dev/null)" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if grep -q "^$test:" "$known" 2>/dev/null; then
      echo "known issue: $name"
    else
      echo "FAILED: $name (log: $result.log)"
      unexpected=$((unexpected + 1))
    fi
  fi
done
echo "test: $passed passed, $failed failed"
[ "$passed" -gt 0 ] && [ "$unexpected" -eq 0 ]
