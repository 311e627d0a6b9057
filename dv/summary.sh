#!/bin/sh
# =============================================================================
# summary.sh : test results against the known-issues list
# =============================================================================

# Stage folder of the last make ci, with -s
stages=
if [ "$1" = "-s" ]; then
  stages=$2
  shift 2
fi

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

# Stage end times from the start of the CI run
if [ -n "$stages" ] && [ -f "$stages/start" ]; then
  start=$(cat "$stages/start")
  printf '  %-14s %11s\n' "stage" "ended at"
  for entry in elab:elaboration lint:lint formal:formal long-build:"long build" \
    block-builds:"block builds" build-phase:"build phase" long-runs:"long test" \
    long-proofs:"long proof" mutant-checks:mutants test-report:tests coverage-report:coverage; do
    file=${entry%%:*}
    label=${entry#*:}
    if [ -f "$stages/$file" ]; then
      read -r end status < "$stages/$file"
      if [ "$status" = 0 ]; then verdict=passed; else verdict=failed; fi
      printf '  %-14s %9s s  %s\n' "$label" "$((end - start))" "$verdict"
    else
      printf '  %-14s %11s\n' "$label" "not run"
    fi
  done
fi

[ "$passed" -gt 0 ] && [ "$unexpected" -eq 0 ]
