#!/usr/bin/env bash
# Mutant equivalence proof

set -euo pipefail
cd "$(dirname "$0")/../../.."
root=$PWD
if (($# < 1)); then
  echo "usage: dv/mutants/proofs/prove.sh ID [DEPTH [ENGINE]], depth and engine default to the miter's own"
  echo "       TRN_MUTANT_PROOF_ROUTE=miter runs the miter of a row that also has an eqy configuration"
  exit 1
fi
id=$1
miter=$root/dv/mutants/proofs/miter_$id.sv
config=$root/dv/mutants/proofs/eqy_$id.eqy
[[ ${TRN_MUTANT_PROOF_ROUTE:-eqy} == miter ]] && config=""
[[ -f $miter || -f $config ]] || { echo "FAIL proof_$id no miter or eqy configuration for the row"; exit 1; }
depth=${2:-$(sed -n 's#^ *// depth: *##p' "$miter" 2>/dev/null || true)}
engine=${3:-$(sed -n 's#^ *// engine: *##p' "$miter" 2>/dev/null || true)}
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

# Prove with eqy when the row has a configuration for it, unless
# TRN_MUTANT_PROOF_ROUTE=miter asks for the miter. The gate is the mutant copy
# under the original module name, and every partition must be proved.
if [[ -f $config ]]; then
  echo "proof: $id, $module against its mutant, eqy"
  mkdir -p "$out/gate"
  sed "s/^module ${module}_mutant\b/module $module/" "$out/${module}_mutant.v" >"$out/gate/$(basename "$file")"
  includes="-I $root/rtl/include -I $root/rtl/common"
  echo "$includes" >"$out/gold.f"
  echo "$includes" >"$out/gate.f"
  for source in "$(dirname "$file")"/*.v; do
    echo "$root/$source" >>"$out/gold.f"
    if [[ $source == "$file" ]]; then
      echo "$out/gate/$(basename "$file")" >>"$out/gate.f"
    else
      echo "$root/$source" >>"$out/gate.f"
    fi
  done

  # Run the partitions one at a time
  (cd "$out" && eqy -f -j 1 -d eqy "$config") >"$out/eqy.log" 2>&1 || true
  proved=$(grep -c "Successfully proved equivalence of partition" "$out/eqy.log" || true)
  failed=$(grep -c "Failed to prove equivalence of partition" "$out/eqy.log" || true)
  echo "eqy: $proved partitions proved, $failed not proved"
  grep "Failed to prove equivalence of partition" "$out/eqy.log" | sed 's/^.*\] /  /' || true
  if ((proved > 0 && failed == 0)) && grep -q "Successfully proved designs equivalent" "$out/eqy.log" &&
    grep -q "DONE (PASS, rc=0)" "$out/eqy.log"; then
    echo "PASS proof_$id ($module equals its mutant at every output and matched net, eqy)"
  else
    tail -3 "$out/eqy.log"
    echo "FAIL proof_$id (log $out/eqy.log)"
  fi
  exit 0
fi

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

# Prove with signal correspondence in ABC. Every register starts at zero and the miter
# holds both copies in reset for the first cycle, then scorr merges the equal register
# pairs by induction and dprove decides what is left.
if [[ $engine == "abc dprove" ]]; then
  echo "proof: $id, $module against its mutant, $engine"

  # Write an output miter from the ports of the module when the miter file asks for one
  if grep -q '^ *// miter: outputs' "$miter"; then
    yosys -ql "$out/ports.log" -p "read_slang -I rtl/include -I rtl/common $file$others --top $module; \
      hierarchy -top $module; write_json $out/ports.json" >/dev/null 2>&1 ||
      { echo "FAIL proof_$id (yosys could not read $module, log $out/ports.log)"; exit 0; }
    MODULE=$module ID=$id python3 - "$out/ports.json" "$out/miter_$id.sv" "$file" "$miter" <<'PY' ||
import json, os, sys
module, name = os.environ["MODULE"], "miter_" + os.environ["ID"]
ports = json.load(open(sys.argv[1]))["modules"][module]["ports"]
if "clk" not in ports or "rst_n" not in ports:
    sys.exit(f"{module} has no clk or rst_n port")
inputs = [(port, len(info["bits"])) for port, info in ports.items() if info["direction"] == "input"]
outputs = [(port, len(info["bits"])) for port, info in ports.items() if info["direction"] == "output"]
width = lambda bits: f"[{bits - 1}:0] " if bits > 1 else ""
source = open(sys.argv[3]).read().split("\n")
directives = open(sys.argv[4]).read().split("\n")
includes = [line.strip() for line in source if line.strip().startswith("`include")]
helpers = [line.split("assert:", 1)[1].strip() for line in directives if line.strip().startswith("// assert:")]
lines = [f"module {name} ("]
lines += [f"    input wire {width(bits)}{port}," for port, bits in inputs[:-1]]
lines += [f"    input wire {width(bits)}{port}" for port, bits in inputs[-1:]]
lines += [");", ""] + [f"  {line}" for line in includes] + ["", "  reg started = 1'b0;", "  always @(posedge clk) started <= 1'b1;", ""]
for copy in ("gold", "mutant"):
    lines += [f"  wire {width(bits)}{copy}_{port};" for port, bits in outputs]
for copy, kind in (("gold", module), ("mutant", module + "_mutant")):
    links = [f"      .{port}(rst_n && started)" if port == "rst_n" else f"      .{port}({port})"
             for port, _ in inputs]
    links += [f"      .{port}({copy}_{port})" for port, _ in outputs]
    lines += ["", f"  {kind} {copy} ("] + [link + "," for link in links[:-1]] + links[-1:] + ["  );"]
lines += ["", "  always @(*) begin"]
lines += [f"    assert (gold_{port} == mutant_{port});" for port, _ in outputs]
lines += [f"    assert ({helper});" for helper in helpers]
lines += ["  end", "", "endmodule", ""]
open(sys.argv[2], "w").write("\n".join(lines))
PY
      { echo "FAIL proof_$id (could not write the output miter)"; exit 0; }
    miter=$out/miter_$id.sv
  fi

  cat >"$out/aiger.ys" <<YS
read_slang -I $root/rtl/include -I $root/rtl/common -I $out $root/$file$others $out/${module}_mutant.v $miter --top miter_$id
prep -flatten -top miter_$id
async2sync
chformal -assume -early
opt -full
techmap
opt -fast
formalff -clk2ff
simplemap
dffunmap
setundef -init -zero
setundef -undriven -zero
setundef -zero
aigmap
opt_clean
stat
write_aiger -zinit $out/miter.aig
YS
  if ! yosys -ql "$out/aiger.log" "$out/aiger.ys" >/dev/null 2>&1; then
    tail -5 "$out/aiger.log"
    echo "FAIL proof_$id (yosys could not write the miter, log $out/aiger.log)"
    exit 0
  fi
  (cd "$out" && yosys-abc -c "read_aiger $out/miter.aig; print_stats; strash; scorr -v; print_stats; dprove -v") >"$out/abc.log" 2>&1 || true
  # Pass only on a decided proof: CEC of the reduced miter is unsatisfiable, or dprove
  # reports the networks equivalent
  if grep -qE "^UNSATISFIABLE |Networks are equivalent" "$out/abc.log" &&
    ! grep -qE "^SATISFIABLE|NOT EQUIVALENT|UNDECIDED" "$out/abc.log"; then
    echo "PASS proof_$id ($module equals its mutant at every output)"
  else
    tail -5 "$out/abc.log"
    echo "FAIL proof_$id (log $out/abc.log)"
  fi
  exit 0
fi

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
