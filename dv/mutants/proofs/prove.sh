#!/usr/bin/env bash
# Mutant equivalence proof

set -euo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD
if (($# < 1)); then
  echo "usage: dv/mutants/proofs/prove.sh ID [DEPTH [ENGINE]], depth and engine default to the miter's own"
  exit 1
fi
id=$1
miter=dv/mutants/proofs/miter_$id.sv
[[ -f $miter ]] || { echo "FAIL proof_$id no miter $miter"; exit 1; }
depth=${2:-$(sed -n 's#^ *// depth: *##p' "$miter")}
engine=${3:-$(sed -n 's#^ *// engine: *##p' "$miter")}
depth=${depth:-24}
engine=${engine:-smtbmc yices}
build=${BUILD:-build}
[[ $build = /* ]] || build=$root/$build
out=$build/mutants/proofs/$id

table=${TRN_MUTANT_TABLE:-dv/mutants/mutants.tsv}
row=$(grep -P "^$id\t" "$table") || { echo "FAIL proof_$id no such row"; exit 1; }
IFS=$'\t' read -r _ _ file line _ _ _ _ old new <<<"$row"
module=$(basename "$file" .v)
rm -rf "$out"
mkdir -p "$out"

# Apply the mutant to a renamed copy of the module
if [[ $(sed -n "${line}p" "$file") != "$old" ]]; then
  echo "FAIL proof_$id line $line of $file no longer matches the table"
  exit 1
fi
NEW_TEXT=$new LINE=$line MODULE=$module python3 - "$file" "$out/${module}_mutant.v" <<'PY'
import os, re, sys
lines = open(sys.argv[1]).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW_TEXT"]
text = "\n".join(lines)
module = os.environ["MODULE"]
text = re.sub(r"^module\s+" + module + r"\b", "module " + module + "_mutant", text, count=1, flags=re.M)
open(sys.argv[2], "w").write(text)
PY

# Take the other modules of the unit unchanged
others=""
for other in "$(dirname "$file")"/*.v; do
  [[ $other == "$file" ]] || others+=" $root/$other"
done

# List the registers of the original for miters that compare the whole state,
# leaving out those named on a "// state except:" line of the miter
except=$(sed -n 's#^ *// state except:##p' "dv/mutants/proofs/miter_$id.sv")
yosys -p "read_slang -I rtl/include -I rtl/common $file$others --top $module; hierarchy -top $module; \
  proc; flatten; opt_clean; select -list t:\$aldff t:\$dff %x:+[Q] t:* %d" 2>/dev/null |
  sed -n "s#^$module/##p" | sed 's/\$driver\$//' | sort -u >"$out/registers.txt"
{
  echo "  wire state_equal = 1'b1"
  while read -r name; do
    [[ " $except " == *" $name "* ]] || echo "      && (gold.$name == mutant.$name)"
  done <"$out/registers.txt"
  echo "      ;"
} >"$out/state_equal.svh"

# Write the SymbiYosys job
cat >"$out/$id.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
$engine

[script]
read_slang -I $root/rtl/include -I $root/rtl/common -I $out $root/$file$others $out/${module}_mutant.v $root/dv/mutants/proofs/miter_$id.sv --top miter_$id
prep -top miter_$id
setundef -zero

SBY

echo "proof: $id, $module against its mutant, $engine, depth $depth"
if sby -f -d "$out/work" "$out/$id.sby" >"$out/sby.log" 2>&1 && grep -q "DONE (PASS" "$out/sby.log"; then
  echo "PASS proof_$id ($module equals its mutant at every output)"
else
  tail -5 "$out/sby.log"
  echo "FAIL proof_$id (log $out/sby.log)"
fi
