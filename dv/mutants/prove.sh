#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of one mutant from reset
# ============================================================================
# Usage: dv/mutants/prove.sh ID [MODULE]
#
# Applies row ID of dv/mutants/mutants.tsv to a copy of rtl/ and proves that
# MODULE of the mutated copy and of the original give the same outputs from
# reset on. MODULE is the module that holds the line, or the one the row
# names as "proof:MODULE", or the second argument. A row given as
# "proof:MODULE:INPUT,..." (MODULE may be empty) holds those inputs low while
# reset is asserted and in the clock after it, which is only sound where the
# register that drives each input in the slice is reset low and cannot rise
# in its first clock out of reset. Prints "ID equivalent"
# and exits 0 only on an unbounded proof. A trace on which the outputs part
# prints "ID differs" (exit 1). Anything else, such as an undecided or
# timed-out proof, a tool error or a line that no longer matches, prints
# "ID error REASON" (exit 3).
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
id=${1:-}
# A parameter set of the tracker lane's rows takes about 110 s of processor
# time, and a fault that the merge leaves large may take many times that.
timeout_s=${MUTANT_PROOF_TIMEOUT:-3600}
[ -n "$id" ] || { echo "usage: dv/mutants/prove.sh ID [MODULE]" >&2; exit 2; }

no_verdict() {
  echo "$id error $1"
  exit 3
}

for tool in yosys yosys-abc flock timeout; do
  command -v "$tool" >/dev/null || no_verdict "$tool is not on PATH"
done

# shellcheck source=dv/mutants/fault.sh
. dv/mutants/fault.sh
fault_row prove.sh
# shellcheck source=dv/formal/miter.sh
. dv/formal/miter.sh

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
held=
if [ "${test#proof:}" != "$test" ]; then
  spec=${test#proof:}
  [ -n "$module" ] || module=${spec%%:*}
  [ "${spec#*:}" != "$spec" ] && held=${spec#*:}
fi
miter_held_low=$(tr ',' ' ' <<< "$held")
if [ -z "$module" ]; then
  module=$(awk -v line="$line" 'NR <= line && /^module / { name = $2 } END { print name }' "$file")
  module=${module%%(*}
  module=${module%%#*}
fi
[ -n "$module" ] || no_verdict "no module found above $file:$line"

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# The original side is the same for every row of one tree, so its
# elaboration is kept under the hash of the sources. Proof rows run side by
# side, so the first one elaborates it while the others wait on a lock.
key=$(cd "$work/gold" && find . -type f | LC_ALL=C sort | xargs sha256sum | sha256sum | cut -c1-16)
cache=build/mutants/elab/$key
mkdir -p build/mutants/elab
exec 9> "build/mutants/elab/$key.lock"
flock 9
if [ ! -f "$cache/gold.modules" ]; then
  miter_elaborate "$work" gold gold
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
miter_elaborate "$work" gate gate

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
miter_prove "$work" gold gate "$module"

if [ "$miter_verdict" = differs ]; then
  echo "$id differs"
  exit 1
fi
if [ "$miter_verdict" != equal ]; then
  no_verdict "$miter_undecided of $miter_count parameter sets of $module undecided, see $work"
fi
echo "$id equivalent"
exit 0
