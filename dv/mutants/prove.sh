#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of one mutant from reset
# ============================================================================
# Usage: dv/mutants/prove.sh ID [MODULE]
#
# Applies row ID of dv/mutants/mutants.tsv to a copy of rtl/ and proves that
# MODULE of the mutated copy and of the original give the same outputs from
# reset on. MODULE is the module that holds the line, or the one the row
# names as "proof:MODULE", or the second argument. Prints "ID equivalent"
# and exits 0 only on an unbounded proof. A trace on which the outputs part
# prints "ID differs" (exit 1). Anything else, such as an undecided or
# timed-out proof, a tool error or a line that no longer matches, prints
# "ID error REASON" (exit 3).
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
id=${1:-}
timeout_s=${MUTANT_PROOF_TIMEOUT:-1200}
[ -n "$id" ] || { echo "usage: dv/mutants/prove.sh ID [MODULE]" >&2; exit 2; }

no_verdict() {
  echo "$id error $1"
  exit 3
}

for tool in yosys sby yosys-abc flock; do
  command -v "$tool" >/dev/null || no_verdict "$tool is not on PATH"
done

# shellcheck source=dv/mutants/fault.sh
. dv/mutants/fault.sh
fault_row prove.sh

# ----------------------------------------------------------------------------
# Original and mutated copies
# ----------------------------------------------------------------------------
work=build/mutants/$id.proof
rm -rf "$work"
mkdir -p "$work"
cp -R rtl "$work/gold"
cp -R rtl "$work/gate"
fault_apply "$work/gate/${file#rtl/}"

module=${2:-}
if [ -z "$module" ] && [ "${test#proof:}" != "$test" ]; then
  module=${test#proof:}
fi
if [ -z "$module" ]; then
  module=$(awk -v line="$line" 'NR <= line && /^module / { name = $2 } END { print name }' "$file")
  module=${module%%(*}
  module=${module%%#*}
fi
[ -n "$module" ] || no_verdict "no module found above $file:$line"

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# Both sides are elaborated from the top, so the module is proved with the
# parameters of each of its instances and not with its defaults.
sources=$(sed -e 's|//.*||' -e 's/^ *//' -e 's/ *$//' rtl/pk_slice.f | grep '\.v$' | tr '\n' ' ')
elaborate() {
  local side=$1
  {
    echo "read -sv -I$side/include $(printf "$side/%s " $sources)"
    echo "hierarchy -top pk_slice"
    echo "write_rtlil $side.il"
    echo "tee -q -o $side.modules ls"
  } > "$work/$side.ys"
  (cd "$work" && yosys -q -l "$side.log" "$side.ys") > /dev/null 2>&1 ||
    no_verdict "elaboration of the $side side failed, see $work/$side.log"
}

# The original side is the same for every row of one tree, so its
# elaboration is kept under the hash of the sources. Proof rows run side by
# side, so the first one elaborates it while the others wait on a lock.
key=$(cd "$work/gold" && find . -type f | LC_ALL=C sort | xargs sha256sum | sha256sum | cut -c1-16)
cache=build/mutants/elab/$key
mkdir -p build/mutants/elab
exec 9> "build/mutants/elab/$key.lock"
flock 9
if [ ! -f "$cache/gold.modules" ]; then
  elaborate gold
  mkdir -p "$cache"
  cp "$work/gold.il" "$cache/gold.il.$$"
  mv "$cache/gold.il.$$" "$cache/gold.il"
  cp "$work/gold.modules" "$cache/gold.modules.$$"
  mv "$cache/gold.modules.$$" "$cache/gold.modules"
else
  ln -s "$(pwd)/$cache/gold.il" "$work/gold.il"
  cp "$cache/gold.modules" "$work/gold.modules"
fi
flock -u 9
exec 9>&-
elaborate gate

awk -v name="$module" '
  { sub(/^ +/, ""); sub(/ +$/, "") }
  $0 == name || $0 ~ ("\\\\" name "$") || index($0, "$paramod\\" name "\\") == 1
' "$work/gold.modules" > "$work/variants"
[ -s "$work/variants" ] || no_verdict "module $module is not instantiated under pk_slice"

# ----------------------------------------------------------------------------
# Miter of each parameter set
# ----------------------------------------------------------------------------
# The two sides share every input. The first clock is assumed to be in reset
# and the outputs are asserted equal on every clock after it, so a proof
# holds for any reset length and any input sequence. Registers that neither
# side resets start from free values, and those that only the original
# resets are free on the mutated side. The miter is mapped to gates first,
# so that out-of-range selects show their undefined bits, and every undefined
# bit then becomes a free value of its own on each side, which can only make
# a proof harder.
proved=0
differs=0
undecided=0
index=0
while IFS= read -r variant; do
  index=$((index + 1))
  dir=$work/v$index
  mkdir -p "$dir"
  echo "$variant" > "$dir/module"

  {
    for side in gold gate; do
      echo "read_rtlil ../$side.il"
      echo "hierarchy -top $variant"
      echo "proc"
      echo "flatten"
      echo "memory_map"
      echo "opt_clean"
      echo "rename $variant $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "miter -equiv -flatten gold gate miter"
    echo "hierarchy -top miter"
    echo "techmap"
    echo "opt -fast"
    echo "setundef -anyseq"
    echo "write_rtlil miter.il"
    echo "tee -q -o ports.v portlist -m miter"
  } > "$dir/miter.ys"
  if ! (cd "$dir" && yosys -q -l miter.log miter.ys) > /dev/null 2>&1; then
    no_verdict "miter of $variant failed, see $dir/miter.log"
  fi
  grep -q '^input \[0:0\] in_clk,\?$' "$dir/ports.v" && grep -q '^input \[0:0\] in_rst_n,\?$' "$dir/ports.v" ||
    no_verdict "$variant has no clk and rst_n inputs"

  awk '
    /^input / { name = $3; sub(/,$/, "", name); inputs[++n] = name; widths[n] = $2 }
    END {
      print "module pk_mutant_check ("
      for (i = 1; i <= n; i++) printf "    input wire %s %s%s\n", widths[i], inputs[i], i < n ? "," : ""
      print ");"
      print "  wire trigger;"
      print ""
      print "  miter u_miter ("
      for (i = 1; i <= n; i++) printf "      .%s(%s),\n", inputs[i], inputs[i]
      print "      .trigger(trigger)"
      print "  );"
      print ""
      print "  reg started = 1'\''b0;"
      print "  always @(posedge in_clk) started <= 1'\''b1;"
      print ""
      print "  always @* begin"
      print "    if (!started) assume (!in_rst_n);"
      print "    if (started) assert (!trigger);"
      print "  end"
      print "endmodule"
    }
  ' "$dir/ports.v" > "$dir/check.sv"

  cat > "$dir/check.sby" <<EOF
[options]
mode prove
timeout $timeout_s

[engines]
abc pdr

[script]
read_rtlil miter.il
read -formal check.sv
prep -top pk_mutant_check

[files]
miter.il
check.sv
EOF

  (cd "$dir" && sby -f check.sby) > "$dir/sby.log" 2>&1 || true
  status=$(awk '{ print $1; exit }' "$dir/check/status" 2>/dev/null || echo missing)
  echo "$status" > "$dir/result"
  case $status in
    PASS) proved=$((proved + 1)) ;;
    FAIL) differs=$((differs + 1)); break ;;
    *)    undecided=$((undecided + 1)) ;;
  esac
done < "$work/variants"

if [ "$differs" -gt 0 ]; then
  echo "$id differs"
  exit 1
fi
if [ "$undecided" -gt 0 ] || [ "$proved" -ne "$index" ]; then
  no_verdict "$undecided of $index parameter sets of $module undecided, see $work"
fi
echo "$id equivalent"
exit 0
