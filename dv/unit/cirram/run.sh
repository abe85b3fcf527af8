#!/bin/sh
# Run the CIR RAM pipeline testbench over seeds and report the bound checker

sim=$1
out=$2
shift 2

for seed in "$@"; do
  log="$out/run_s$seed.log"
  echo "running CIR RAM pipeline testbench, seed $seed"
  "$sim" +seed="$seed" +trn_ram_seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+error+limit+1000 +verilator+coverage+file+"$out/coverage_s$seed.dat" 2>&1 | tee "$log"

  # Report every checker assertion that fired during the run
  fired=$(grep -o 'Assertion failed in [^ :]*' "$log" | sed 's/.*\.//' | sort | uniq -c | awk '{printf " %s x%s", $2, $1}')
  if [ -n "$fired" ]; then
    echo "FAIL unit_cirram_assertions_s$seed checker assertions fired:$fired"
  elif grep -q '^cirram: done' "$log"; then
    echo "PASS unit_cirram_assertions_s$seed no checker assertion fired"
  else
    echo "FAIL unit_cirram_run_s$seed simulation ended early"
  fi
done

# Force a bank clash once, the bound checker must catch it
log="$out/run_clash.log"
echo "running CIR RAM pipeline testbench with a forced bank clash"
"$sim" +force_clash +verilator+rand+reset+2 +verilator+coverage+file+"$out/coverage_clash.dat" >"$log" 2>&1
if grep -q 'Assertion failed in [^ ]*a_bank_disjoint' "$log"; then
  echo "PASS unit_cirram_checker_live a_bank_disjoint fired on a forced clash"
else
  echo "FAIL unit_cirram_checker_live a_bank_disjoint did not fire on a forced clash, log in $log"
fi
exit 0
