#!/usr/bin/env bash
# Test suite runner
#
# Every non-empty line of dv/suites.txt that does not start with '#' is one
# suite: a shell command run from the repository root. Lines that start with
# "build:" are builds shared by several suites. They run first, one after
# another, and a failed build counts as one failed test named build_N. The
# suites then run side by side, TRN_TEST_JOBS at a time, each with its output in
# its own log, printed whole when the suite ends.
#
# A suite prints one line "PASS name" or "FAIL name" for each test it ran (text
# may follow the name) and exits non-zero if it could not run. A suite that
# exits non-zero, times out or prints no result line counts as one failed test
# named after the suite. Tests named in dv/known_failures.txt ("name  # reason")
# are run and reported, but do not fail the run. Suite commands given as
# arguments replace the suites file and keep their logs in tests/given. The last
# line printed is "N passed, M failed".

set -u
cd "$(dirname "$0")/.."

suites_file=${TRN_SUITES:-dv/suites.txt}
known_file=${TRN_KNOWN_FAILURES:-dv/known_failures.txt}
suite_timeout=${TRN_SUITE_TIMEOUT:-3600}
jobs=${TRN_TEST_JOBS:-3}
build=${BUILD:-build}
[[ $build = /* ]] || build=$PWD/$build
export BUILD=$build
log_dir=$build/tests
(($# > 0)) && log_dir=$build/tests/given
mkdir -p "$log_dir"
start=$SECONDS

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

# Read the builds and suites
builds=()
suites=()
if (($# > 0)); then
  suites=("$@")
else
  while IFS= read -r line; do
    if [[ $line =~ ^build:[[:space:]]*(.*)$ ]]; then
      builds+=("${BASH_REMATCH[1]}")
    else
      suites+=("$line")
    fi
  done < <(grep -v '^[[:space:]]*\(#\|$\)' "$suites_file")
fi
total=${#suites[@]}
if ((total == 0)); then
  echo "no suites listed in $suites_file"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run the shared builds in order
index=0
for command in "${builds[@]}"; do
  index=$((index + 1))
  log=$log_dir/build_$index.log
  echo "=== build $index: $command"
  timeout -k 10 "$suite_timeout" bash -c "$command" </dev/null >"$log" 2>&1
  status=$?
  cat "$log"
  if ((status != 0)); then
    echo "FAIL build $index ($command): exit status $status, log in $log"
    record FAIL "build_$index"
  fi
done
echo "=== builds done in $((SECONDS - start))s, running $total suites, $jobs at a time"

# Run one suite into its log and leave its exit status, wall time and CPU time beside it
run_suite() {
  local index=$1 command=$2 log=$log_dir/suite_$1.log began=$SECONDS status cpu
  timeout -k 10 "$suite_timeout" bash -c "$command" </dev/null >"$log" 2>&1
  status=$?
  times >"$log.times"
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
    printf "%d", total + 0.5 }' "$log.times")
  echo "$status $((SECONDS - began)) $cpu" >"$log.status"
}

# Print a finished suite and count its results
finish_suite() {
  local index=$1 log=$log_dir/suite_$1.log status seconds cpu results=0 reason
  if ! read -r status seconds cpu <"$log.status"; then
    status=1 seconds=0 cpu=0
  fi
  echo "=== [$index/$total] ${suites[index - 1]}"
  cat "$log"
  while read -r verdict name _; do
    record "$verdict" "$name"
    results=$((results + 1))
  done < <(grep -E '^(PASS|FAIL) [^ ]+' "$log")

  # Treat a broken suite as one failed test
  if ((status != 0 || results == 0)); then
    reason="exit status $status"
    ((status == 124)) && reason="timed out after ${suite_timeout}s"
    ((results == 0)) && reason="$reason, no results"
    echo "FAIL suite $index (${suites[index - 1]}): $reason, log in $log"
    record FAIL "suite_$index"
  fi
  echo "=== [$index/$total] done in ${seconds}s, ${cpu}s of CPU"
}

# Keep the given number of suites running, reporting each as it ends
declare -A running=()
next=1
while ((next <= total || ${#running[@]} > 0)); do
  while ((next <= total && ${#running[@]} < jobs)); do
    rm -f "$log_dir/suite_$next.log.status" "$log_dir/suite_$next.log.times"
    echo "=== [$next/$total] started: ${suites[next - 1]}"
    run_suite "$next" "${suites[next - 1]}" &
    running[$!]=$next
    next=$((next + 1))
  done
  wait -n -p done_pid
  index=${running[$done_pid]}
  unset "running[$done_pid]"
  finish_suite "$index"
done
echo "=== suites done in $((SECONDS - start))s"

# Summarize
echo
if (($# == 0)); then
  for name in "${!known[@]}"; do
    [[ -z ${seen[$name]:-} && $name != coverage_* ]] && echo "known failure not run: $name"
  done
fi
for name in "${fixed[@]}"; do
  echo "known failure now passes: $name (remove it from $known_file)"
done
((known_failed > 0)) && echo "$known_failed known failures, listed in $known_file"
for name in "${failures[@]}"; do
  echo "failed: $name"
done
echo "$passed passed, $failed failed"
((failed == 0))
