#!/usr/bin/env bash
# Mutant runner
#
# Each row of the mutant table is applied to its own copy of the repository
# under $BUILD/mutants/ and its suite command is run there. A mutant is killed
# when the run prints "FAIL <test>" for the named test or a FAIL line from a
# testbench watchdog. A build error or a wall-clock time-out is no kill.
# A survivor with a miter or an eqy configuration in dv/mutants/proofs is proved
# equivalent there, and other survivors may be waived in dv/mutants/waivers.txt
# ("id  # reason", two at most). A survivor listed in
# dv/mutants/known_failures.txt is reported as a known failure and does not
# fail the run.

set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD

table=${TRN_MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${TRN_MUTANT_WAIVERS:-dv/mutants/waivers.txt}
known_file=${TRN_MUTANT_KNOWN:-dv/mutants/known_failures.txt}
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
out=$build/mutants
limit=${TRN_MUTANT_TIMEOUT:-900}
proof_limit=${TRN_MUTANT_PROOF_TIMEOUT:-1800}
jobs=${TRN_MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}
only=${TRN_MUTANT_ROWS:-}

# Keep the project's Python environment, because every copy builds in its own folder
for venv in "$build/venv" "$root/build/venv"; do
  if [[ -x $venv/bin/python3 ]]; then
    PATH=$venv/bin:$PATH
    break
  fi
done
export PATH

# Share compiled objects between the copies, because a one-line fault leaves most
# of the generated simulator unchanged. Paths are taken relative to the copies' folder.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
  export CCACHE_BASEDIR=$out
  export CCACHE_NOHASHDIR=1
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi
header=$'id\tunit\tfile\tline\tkind\toperator\ttest\tcommand\told\tnew'

if [[ ! -f $table ]] || [[ $(head -n 1 "$table") != "$header" ]]; then
  echo "mutants: FAIL, $table is missing or has the wrong header"
  exit 1
fi
rows=$(tail -n +2 "$table" | grep -c -v '^[[:space:]]*$' || true)
if ((rows == 0)); then
  echo "mutants: FAIL, $table has no rows yet, so nothing can be run"
  echo "0 passed, 1 failed"
  exit 1
fi

# Find lines that moved since the table was last re-pointed, without changing the table
mkdir -p "$build"
located=$build/mutants_located.tsv
python3 scripts/mutants_repoint.py --table "$table" --output "$located" | sed 's/^mutants_repoint:/mutants: located,/'
table=$located

# Keep the rows named by id or unit in TRN_MUTANT_ROWS, in that order, when it is set
if [[ -n $only ]]; then
  selected=$build/mutants_selected.tsv
  {
    head -n 1 "$table"
    for name in $only; do
      awk -F'\t' -v name="$name" 'NR > 1 && ($1 == name || $2 == name)' "$table"
    done | awk '!seen[$0]++'
  } >"$selected"
  table=$selected
  rows=$(tail -n +2 "$table" | grep -c -v '^[[:space:]]*$' || true)
  if ((rows == 0)); then
    echo "mutants: FAIL, no row matches TRN_MUTANT_ROWS='$only'"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi

rm -rf "$out"
mkdir -p "$out"

# Copy the work tree without build products or history
copy_tree() {
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# Classify one run from its log and exit status
verdict() {
  local log=$1 status=$2 test=$3
  if ((status == 124 || status == 137)); then
    echo timeout
  elif grep -qE "^FAIL ${test}( |$)|^FAIL [^ ]*watchdog" "$log"; then
    echo killed
  elif ! grep -qE '^(PASS|FAIL) ' "$log"; then
    echo error
  else
    echo survived
  fi
}

# Run one suite command on the unmutated design, in the work tree and its own build folder
run_baseline() {
  local command=$1 log
  log=$out/baseline/run_$(printf '%s' "$command" | md5sum | cut -c1-8).log
  (cd "$root" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL BUILD="$build" timeout -k 10 "$limit" bash -c "$command" </dev/null >"$log" 2>&1) || true
}
export -f run_baseline copy_tree
# List the ids of a waiver or known-failure file, one per line, reasons after '#'
list_ids() {
  local entry id
  [[ -f $1 ]] || return 0
  while IFS= read -r entry; do
    id=${entry%%#*}
    id=${id//[[:space:]]/}
    [[ -n $id ]] && echo "$id"
  done <"$1"
  return 0
}

known_ids=$(list_ids "$known_file" | tr '\n' ' ')
export out root build limit proof_limit table known_ids

# Check that every test passes on the unmutated design. Each bench is built once (the part
# of a command before its first "&&", up to date after make test), then the commands run side by side.
echo "mutants: $rows rows, $jobs jobs, ${limit}s limit each and ${proof_limit}s for a proof"
pairs=$(tail -n +2 "$table" | grep -v '^[[:space:]]*$' | awk -F'\t' '{print $7 "\t" $8}' | sort -u)
commands=$(cut -f2 <<<"$pairs" | sort -u)
mkdir -p "$out/baseline"
echo "mutants: baseline builds in $build"
{ grep -F ' && ' <<<"$commands" || true; } | sed 's/ && .*//' | sort -u | tr '\n' '\0' |
  xargs -0 -r -P "$jobs" -I{} bash -c 'run_baseline "$1"' _ {}
echo "mutants: baseline runs of $(wc -l <<<"$commands") commands ($((SECONDS))s)"
tr '\n' '\0' <<<"$commands" | xargs -0 -P "$jobs" -I{} bash -c 'run_baseline "$1"' _ {}
baseline_failed=0
while IFS=$'\t' read -r test command; do
  log=$out/baseline/run_$(printf '%s' "$command" | md5sum | cut -c1-8).log
  if ! grep -qE "^PASS ${test}( |$)" "$log"; then
    echo "mutants: FAIL, $test does not pass on the unmutated design (log $log)"
    baseline_failed=1
  fi
done <<<"$pairs"
if ((baseline_failed)); then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "mutants: baseline passes ($((SECONDS))s)"

# Run a row's command in its copy and stop it as soon as the named test or a watchdog
# fails, because later tests of the same command cannot change the verdict. Prints the
# exit status, 124 after the wall-clock limit.
run_watched() {
  local dir=$1 command=$2 test=$3 pid status=0 deadline=$((SECONDS + limit))
  (cd "$dir" && exec env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL BUILD="$dir/build" \
    setsid -w bash -c "$command" </dev/null >"$dir/run.log" 2>&1) &
  pid=$!
  while kill -0 "$pid" 2>/dev/null; do
    if grep -qE "^FAIL ${test}( |$)|^FAIL [^ ]*watchdog" "$dir/run.log" 2>/dev/null; then
      kill -TERM -- "-$pid" 2>/dev/null || true
      break
    fi
    if ((SECONDS >= deadline)); then
      kill -KILL -- "-$pid" 2>/dev/null || true
      wait "$pid" 2>/dev/null || true
      echo 124
      return
    fi
    sleep 2
  done
  wait "$pid" 2>/dev/null || status=$?
  echo "$status"
}

# Tell whether a row has a miter or an eqy configuration to prove it with
has_proof() {
  [[ -f $root/dv/mutants/proofs/miter_$1.sv || -f $root/dv/mutants/proofs/eqy_$1.eqy ]]
}

# Run one mutant
run_one() {
  local row=$1 id unit file line kind operator test command old new dir status result current started=$SECONDS
  IFS=$'\t' read -r id unit file line kind operator test command old new <<<"$row"
  dir=$out/$id
  copy_tree "$dir"
  current=$(sed -n "${line}p" "$dir/$file" 2>/dev/null || true)
  if [[ $current != "$old" ]]; then
    result=stale
  else
    NEW_TEXT=$new LINE=$line python3 - "$dir/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW_TEXT"]
open(path, "w").write("\n".join(lines))
PY
    status=$(run_watched "$dir" "$command" "$test")
    result=$(verdict "$dir/run.log" "$status" "$test")
    if [[ $result == survived && " $known_ids " == *" $id "* ]]; then
      echo "proof of $id not run, the row is a listed known failure" >"$dir/proof.log"
    elif [[ $result == survived ]] && has_proof "$id"; then
      if TRN_MUTANT_TABLE=$table BUILD="$dir/build" timeout -k 10 "$proof_limit" "$root/dv/mutants/proofs/prove.sh" "$id" >"$dir/proof.log" 2>&1 &&
        grep -q "^PASS proof_$id " "$dir/proof.log"; then
        result=equivalent
      fi
    fi
    if [[ $result == killed ]]; then
      rm -rf "${dir:?}/build"
    fi
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$result" "$unit" "$file:$line" >"$out/$id.result"
  echo "mutants: $id $unit $file:$line $operator: $result ($((SECONDS - started))s)"
}
export -f run_one run_watched verdict has_proof

# Start the longest rows first: rows with a proof, then the unit benches that simulate
# several cases in one run, then the rest in table order
order() {
  local row id command rank
  while IFS= read -r row; do
    [[ $row =~ ^[[:space:]]*$ ]] && continue
    IFS=$'\t' read -r id _ _ _ _ _ _ command _ <<<"$row"
    if has_proof "$id"; then
      rank=0
    elif [[ $command == *dv/unit/cirram/* ]]; then
      rank=1
    else
      rank=2
    fi
    printf '%s\t%s\n' "$rank" "$row"
  done < <(tail -n +2 "$table") | sort -s -t $'\t' -k1,1n | cut -f2-
}

order | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# Summarize
declare -A waived=()
for id in $(list_ids "$waivers"); do
  waived[$id]=1
done
if ((${#waived[@]} > 2)); then
  echo "mutants: FAIL, ${#waived[@]} waivers in $waivers, at most two are allowed"
  exit 1
fi

declare -A known=()
for id in $known_ids; do
  known[$id]=1
done

killed=0
equivalent=0
waived_count=0
known_count=0
problems=0
cat "$out"/*.result | sort >"$out/results.tsv"
while IFS=$'\t' read -r id result unit place; do
  case $result in
    killed) killed=$((killed + 1)) ;;
    equivalent)
      echo "mutants: $id at $place survived, proved equivalent"
      equivalent=$((equivalent + 1))
      ;;
    survived)
      if [[ -n ${waived[$id]:-} ]]; then
        echo "mutants: $id survived, waived"
        waived_count=$((waived_count + 1))
      elif [[ -n ${known[$id]:-} ]]; then
        echo "mutants: $id at $place survived with no decided proof, a listed known failure"
        known_count=$((known_count + 1))
      else
        echo "mutants: $id at $place survived"
        problems=$((problems + 1))
      fi
      ;;
    stale)
      echo "mutants: $id at $place no longer matches its line, remove the row"
      problems=$((problems + 1))
      ;;
    error)
      echo "mutants: $id at $place does not build or run, remove the row (log $out/$id/run.log)"
      problems=$((problems + 1))
      ;;
    timeout)
      echo "mutants: $id at $place timed out, which is no kill"
      problems=$((problems + 1))
      ;;
  esac
done <"$out/results.tsv"
echo "mutants: results in $out/results.tsv, run took $((SECONDS / 60)) min"
echo "mutants: $killed killed, $equivalent proved equivalent, $waived_count waived, $known_count known failures, $problems failed"
echo "$((killed + equivalent + waived_count)) passed, $problems failed"
((problems == 0))
