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

# List the registers of TOP in the original for miters that compare the whole state,
# leaving out those named on a "// state except:" line of the miter. PREFIX is the
# path of TOP below gold and mutant, empty or ending in a dot.
except=$(sed -n 's#^ *// state except:##p' "dv/mutants/proofs/miter_$id.sv")
list_state() {
  local top=$1 prefix=$2 name
  yosys -p "read_slang -I rtl/include -I rtl/common $file$others --top $top; hierarchy -top $top; \
    proc; flatten; opt_clean; select -list t:\$aldff t:\$dff %x:+[Q] t:* %d" 2>/dev/null |
    sed -n "s#^$top/##p" | sed 's/\$driver\$//' | sort -u >"$out/registers.txt"
  {
    echo "  wire state_equal = 1'b1"
    while read -r name; do
      [[ " $except " == *" $name "* ]] || echo "      && (gold.$prefix$name == mutant.$prefix$name)"
    done <"$out/registers.txt"
    echo "      ;"
  } >"$out/state_equal.svh"
}
list_state "$module" ""

# Put the mutant inside renamed copies of the parents named on "// parent: MODULE PATH"
# lines of the miter, innermost first. The registers of the outermost parent, which sits
# at PATH below gold and mutant, then replace those of the module in the compared state.
state_module=""
child=$module
while read -r parent path; do
  [[ -n $parent ]] || continue
  source=$(grep -l -E "^module\s+$parent\b" rtl/*.v rtl/*/*.v | head -n 1)
  [[ -n $source ]] || { echo "FAIL proof_$id no source for parent $parent"; exit 1; }
  PARENT=$parent CHILD=$child python3 - "$source" "$out/${parent}_mutant.v" <<'PY' ||
import os, re, sys
parent, child = os.environ["PARENT"], os.environ["CHILD"]
text = open(sys.argv[1]).read()
text, modules = re.subn(r"^module\s+" + parent + r"\b", "module " + parent + "_mutant", text, count=1, flags=re.M)
text, instances = re.subn(r"^(\s*)" + child + r"(\s)", r"\g<1>" + child + r"_mutant\g<2>", text, flags=re.M)
if modules != 1 or instances < 1:
    sys.exit(f"{parent} has no instance of {child}")
open(sys.argv[2], "w").write(text)
PY
    { echo "FAIL proof_$id (could not put the mutant inside $parent)"; exit 1; }
  [[ "$file$others " == *"/$source "* || $source == "$file" ]] || others+=" $root/$source"
  state_module=$parent
  state_path=${path:+$path.}
  child=$parent
done < <(sed -n 's#^ *// parent: *##p' "$miter")
if [[ -n $state_module ]]; then
  list_state "$state_module" "$state_path"
  [[ -s $out/registers.txt ]] || { echo "FAIL proof_$id (no registers listed for $state_module)"; exit 1; }
  for parent in $(sed -n 's#^ *// parent: *\([^ ]*\).*#\1#p' "$miter"); do
    others+=" $out/${parent}_mutant.v"
  done
fi

# Prove on a product of the two copies when the miter asks for shared registers. The
# logic of the mutant reads every register outside the "state except" list from its twin
# in the original, and the mutant's own flop is left only for state_equal, which then
# checks that each next value stays equal. Identical logic merges, so the solver sees
# one copy of the arithmetic.
if grep -q '^ *// miter: shared registers' "$miter"; then
  echo "proof: $id, $module against its mutant, $engine, depth $depth, registers shared"
  grep -q 'assert (state_equal);' "$miter" ||
    { echo "FAIL proof_$id (a miter with shared registers must assert state_equal)"; exit 0; }
  yosys -ql "$out/ports.log" -p "read_slang -I rtl/include -I rtl/common $file$others --top $module; \
    hierarchy -top $module; write_json $out/ports.json" >/dev/null 2>&1 ||
    { echo "FAIL proof_$id (yosys could not read $module, log $out/ports.log)"; exit 0; }
  yosys -ql "$out/flat.log" -p "read_slang -I $root/rtl/include -I $root/rtl/common -I $out $root/$file$others \
    $out/${module}_mutant.v $miter --top miter_$id; prep -flatten -top miter_$id; write_json $out/flat.json" >/dev/null 2>&1 ||
    { echo "FAIL proof_$id (yosys could not read the miter, log $out/flat.log)"; exit 0; }
  MODULE=$module TOP=miter_$id EXCEPT=$except python3 - "$out/flat.json" "$out/ports.json" "$out/registers.txt" \
    "$out/product.json" <<'PY' ||
import json, os, sys
design = json.load(open(sys.argv[1]))
top = design["modules"][os.environ["TOP"]]
cells, nets = top["cells"], top["netnames"]
ports = json.load(open(sys.argv[2]))["modules"][os.environ["MODULE"]]["ports"]
outputs = [port for port, info in ports.items() if info["direction"] == "output"]
apart = set(os.environ["EXCEPT"].split())
checked = set(open(sys.argv[3]).read().split()) - apart
flops = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre"}

# Name every flop of the two copies by the registers that its output drives whole
names = {}
for net, info in nets.items():
    names.setdefault(tuple(info["bits"]), []).append(net)
copies = {"gold": {}, "mutant": {}}
for name, cell in cells.items():
    if cell["type"] not in flops:
        continue
    found = names.get(tuple(cell["connections"]["Q"]), [])
    for copy in copies:
        registers = sorted(net[len(copy) + 1:] for net in found if net.startswith(copy + "."))
        if registers:
            copies[copy][name] = registers

# Pair the flops. A register is shared only when the miter compares it, and the
# excepted registers stay apart.
gold = {registers[0]: name for name, registers in copies["gold"].items()}
twin, kept = {}, []
for name, registers in copies["mutant"].items():
    if apart & set(registers) or not checked & set(registers) or registers[0] not in gold:
        kept.append(registers[0])
        continue
    mine, theirs = cells[name]["connections"]["Q"], cells[gold[registers[0]]]["connections"]["Q"]
    if len(mine) != len(theirs):
        sys.exit(f"register {registers[0]} differs in width between the copies")
    twin.update(zip(mine, theirs))
missing = apart - {register for registers in copies["mutant"].values() for register in registers}
if missing or not twin:
    sys.exit(f"no register {' '.join(sorted(missing))} in the mutant" if missing else "no register to share")
print(f"registers: {len(copies['mutant']) - len(kept)} shared, kept apart: {' '.join(sorted(kept))}")

# Collect the logic of the mutant back from its flop inputs and its outputs, up to flops
driver = {}
for name, cell in cells.items():
    for port, bits in cell["connections"].items():
        if cell["port_directions"][port] == "output":
            driver.update((bit, name) for bit in bits)
cone = set(copies["mutant"])
pending = [bit for name in cone for port, bits in cells[name]["connections"].items()
           if cells[name]["port_directions"][port] == "input" for bit in bits]
for port in outputs:
    if "mutant." + port not in nets:
        sys.exit(f"no output {port} of the mutant in the miter")
    pending += nets["mutant." + port]["bits"]
seen = set()
while pending:
    bit = pending.pop()
    if isinstance(bit, str) or bit in seen:
        continue
    seen.add(bit)
    name = driver.get(bit)
    if name is None or name in cone or cells[name]["type"] in flops:
        continue
    cone.add(name)
    pending += [bit for port, bits in cells[name]["connections"].items()
                if cells[name]["port_directions"][port] == "input" for bit in bits]

# Read the shared registers of the original in that logic only, so the miter's checks
# still see the mutant's own flops
rewired = 0
for name in cone:
    cell = cells[name]
    for port, bits in cell["connections"].items():
        if cell["port_directions"][port] == "input" and any(bit in twin for bit in bits if not isinstance(bit, str)):
            cell["connections"][port] = [bit if isinstance(bit, str) else twin.get(bit, bit) for bit in bits]
            rewired += 1
print(f"logic: {len(cone)} cells of the mutant, {rewired} inputs moved to the original")
json.dump(design, open(sys.argv[4], "w"))
PY
    { echo "FAIL proof_$id (could not build the product)"; exit 0; }

  cat >"$out/$id.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
$engine

[script]
read_json $out/product.json
prep -top miter_$id
setundef -zero
opt
SBY
  if sby -f -d "$out/work" "$out/$id.sby" >"$out/sby.log" 2>&1 && grep -q "DONE (PASS" "$out/sby.log"; then
    echo "PASS proof_$id ($module equals its mutant at every output)"
  else
    tail -5 "$out/sby.log"
    echo "FAIL proof_$id (log $out/sby.log)"
  fi
  exit 0
fi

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
  echo "PASS proof_$id ($module equals its mutant at every output${state_module:+ of $state_module})"
else
  tail -5 "$out/sby.log"
  echo "FAIL proof_$id (log $out/sby.log)"
fi
