#!/usr/bin/env bash
# Run a list of testbench runs and total their results
#
# usage: run_tests.sh LOG_DIR COMMAND_TEMPLATE NAME:SEED...
# The template's @TEST@ and @SEED@ are replaced for each run. A run passes
# only when it exits 0 and its log ends with "N passed, 0 failed". A failing
# run whose test is listed in dv/tb/known_issues.txt, by name or as
# name:seed for one seed only, is reported as a known issue and does not
# fail the list; a listed test that passes is reported so that its entry
# can be removed. With RUN_TIMEOUT set to a number of seconds, a run still
# going after that wall time is stopped and fails as a time-out.

set -u
log_dir=$1
template=$2
shift 2
mkdir -p "$log_dir"

known_list=$(dirname "$0")/known_issues.txt
timeout_s=${RUN_TIMEOUT:-0}
passed=0
failed=0
known=0

is_known() {
  [[ -f "$known_list" ]] && grep -q -E "^$1([[:space:]]|$)" "$known_list"
}
for run in "$@"; do
  test=${run%%:*}
  seed=${run##*:}
  log="$log_dir/${test}_seed${seed}.log"
  command=${template//@TEST@/$test}
  command=${command//@SEED@/$seed}
  echo "running $test (seed $seed)"
  start=$(date +%s)
  if [[ $timeout_s -gt 0 ]]; then
    timeout --kill-after=30 "$timeout_s" bash -c "$command" >"$log" 2>&1
  else
    bash -c "$command" >"$log" 2>&1
  fi
  status=$?
  elapsed=$(($(date +%s) - start))
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -1)
  if [[ $timeout_s -gt 0 && ($status -eq 124 || $status -eq 137) ]]; then
    summary="time-out after ${timeout_s}s"
    echo "$summary" >>"$log"
  fi
  if [[ $status -eq 0 && $summary =~ ^[0-9]+\ passed,\ 0\ failed$ ]]; then
    echo "  PASS $test seed $seed: $summary (${elapsed}s)"
    (is_known "$test" || is_known "$test:$seed") && echo "  note: $test is listed as a known issue but passed"
    passed=$((passed + 1))
  elif is_known "$test" || is_known "$test:$seed"; then
    echo "  KNOWN ISSUE $test seed $seed: exit $status, ${summary:-no result line} (${elapsed}s), log $log"
    grep -m 5 -E 'FAIL|Error|error' "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "  FAIL $test seed $seed: exit $status, ${summary:-no result line} (${elapsed}s), log $log"
    grep -m 5 -E 'FAIL|Error|error' "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

[[ $known -gt 0 ]] && echo "$known runs failed as listed known issues"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $((passed + known)) -gt 0 ]]
