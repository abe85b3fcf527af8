#!/usr/bin/env bash
# Test suite runner
#
# Every non-empty line of dv/suites.txt that does not start with '#' is one
# suite: a shell command run from the repository root. A suite prints one line
# "PASS name" or "FAIL name" for each test it ran (text may follow the name) and
# exits non-zero if it could not run. A suite that exits non-zero, times out or
# prints no result line counts as one failed test named after the suite.
# Tests named in dv/known_failures.txt ("name  # reason") are run and reported,
# but do not fail the run. The last line printed is "N passed, M failed".

set -u
cd "$(dirname "$0")/.."

suites_file=${TRN_SUITES:-dv/suites.txt}
known_file=${TRN_KNOWN_FAILURES:-dv/known_failures.txt}
suite_timeout=${TRN_SUITE_TIMEOUT:-1800}
build=${BUILD:-build}
[[ $build = /* ]] || build=$PWD/$build
export BUILD=$build
log_dir=$build/tests
mkdir -p "$log_dir"

declare -A known=()
if [[ -f $known_file ]]; then
  while IFS= read -r line; do
    name=${line%%#*}
    name=${name//[[:space:]]/}
    [[ -n $name ]] && known[$name]=1
  done <"$known_file"
fi

passed=0
failed=0
known_failed=0
declare -A seen=()
failures=()
fixed=()

# Record one test result
record() {
  local verdict=$1 name=$2
  seen[$name]=1
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
    [[ -n ${known[$name]:-} ]] && fixed+=("$name")
  elif [[ -n ${known[$name]:-} ]]; then
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

mapfile -t suites < <(grep -v '^[[:space:]]*\(#\|$\)' "$suites_file")
total=${#suites[@]}
if ((total == 0)); then
  echo "no suites listed in $suites_file"
  echo "0 passed, 1 failed"
  exit 1
fi

index=0
for suite in "${suites[@]}"; do
  index=$((index + 1))
  log=$log_dir/suite_$index.log
  echo "=== [$index/$total] $suite"
  start=$SECONDS
  timeout -k 10 "$suite_timeout" bash -c "$suite" </dev/null >"$log" 2>&1 &
  runner=$!
  tail -n +1 -f --pid=$runner "$log" 2>/dev/null
  wait $runner
  status=$?
  results=0
  while read -r verdict name _; do
    record "$verdict" "$name"
    results=$((results + 1))
  done < <(grep -E '^(PASS|FAIL) [^ ]+' "$log")

  # Treat a broken suite as one failed test
  if ((status != 0 || results == 0)); then
    reason="exit status $status"
    ((status == 124)) && reason="timed out after ${suite_timeout}s"
    ((results == 0)) && reason="$reason, no results"
    echo "FAIL suite $index ($suite): $reason, log in $log"
    record FAIL "suite_$index"
  fi
  echo "=== [$index/$total] done in $((SECONDS - start))s"
done

# Summarize
echo
for name in "${!known[@]}"; do
  [[ -z ${seen[$name]:-} ]] && echo "known failure not run: $name"
done
for name in "${fixed[@]}"; do
  echo "known failure now passes: $name (remove it from $known_file)"
done
((known_failed > 0)) && echo "$known_failed known failures, listed in $known_file"
for name in "${failures[@]}"; do
  echo "failed: $name"
done
echo "$passed passed, $failed failed"
((failed == 0))
