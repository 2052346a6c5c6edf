#!/usr/bin/env bash
# Runs each named test run (make's run-<name> target), one log each, and prints
# the closing count. Runs named in tests/known_failures.txt may fail without failing the suite.
set -u
build=${BUILD:-build}
mkdir -p "$build/logs"
known=$(grep -v '^#' tests/known_failures.txt 2>/dev/null | awk '{print $1}')
passed=0 failed=0 unexpected=0
for run in "$@"; do
  log="$build/logs/$run.log"
  start=$(date +%s)
  if timeout "${RUN_TIMEOUT:-900}" make --no-print-directory -s "run-$run" >"$log" 2>&1; then
    result=PASS; passed=$((passed + 1))
    if grep -qx "$run" <<<"$known"; then result="PASS (listed in tests/known_failures.txt: take it off the list)"; fi
  else
    result=FAIL; failed=$((failed + 1))
    if grep -qx "$run" <<<"$known"; then result="FAIL (known issue)"; else unexpected=$((unexpected + 1)); fi
  fi
  printf '%-34s %s  %ss\n' "$run" "$result" "$(( $(date +%s) - start ))"
  grep -E '^(MEASURED|RESULT)' "$log" | sed 's/^/    /'
  [ "${result%% *}" = PASS ] || tail -n 15 "$log" | sed 's/^/    | /'
done
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
