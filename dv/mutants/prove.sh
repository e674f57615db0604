#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of one mutant against its module
# ============================================================================
# Usage: dv/mutants/prove.sh ID
#
# Applies row ID of dv/mutants/mutants.tsv to a copy of its file and proves
# the mutated module equal to the original with eqy, the mutated line's
# module as top and its submodules read from the file list. Prints "ID equivalent" and exits 0 only on a proof; a
# difference prints "ID differs" (exit 1), and anything else, such as an
# undecided partition, a tool error or a line that no longer matches,
# prints "ID error REASON" (exit 3).
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
id=${1:-}
[ -n "$id" ] || { echo "usage: dv/mutants/prove.sh ID" >&2; exit 2; }

no_verdict() {
  echo "$id error $1"
  exit 3
}

command -v eqy >/dev/null || no_verdict "eqy is not on PATH"

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "prove.sh: no row $id in $table" >&2; exit 2; }
IFS=$'\t' read -r _ _ file line old new _ <<< "$row"

# ----------------------------------------------------------------------------
# Mutated copy
# ----------------------------------------------------------------------------
work=build/mutants/$id.proof
rm -rf "$work"
mkdir -p "$work"
gate=$work/$(basename "$file")

current=$(sed -n "${line}p" "$file" | sed -e 's/^ *//' -e 's/ *$//')
[ "$current" = "$old" ] || no_verdict "line $file:$line no longer reads as the table's old text"

indent=$(sed -n "${line}p" "$file" | sed -e 's/[^ ].*//')
awk -v line="$line" -v text="$indent$new" 'NR == line { print text; next } { print }' \
  "$file" > "$gate"
cmp -s "$file" "$gate" && no_verdict "the fault leaves $file unchanged"

# The module that holds the line is the top of both sides.
top=$(awk -v line="$line" 'NR <= line && /^module / { name = $2 } END { print name }' "$file")
top=${top%%(*}
top=${top%%#*}
[ -n "$top" ] || no_verdict "no module found above $file:$line"

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Registers are matched by name, so a fault that is unobservable only through
# the sequence of states is not proved here and needs a test. Note that the
# check has also reported sequencer faults equivalent that reg_reset catches
# (a default and a reset value set to 1), so an "equivalent" here is not yet
# taken as a verdict for any row.
# Both sides read every source of the file list, so that the module's own
# submodules are found, and the gate side reads the mutated copy in place of
# its file.
include=$(pwd)/rtl/include
sources=$(sed -e 's|//.*||' -e 's/^ *//' -e 's/ *$//' rtl/pk_slice.f | grep '\.v$' | sed "s|^|$(pwd)/rtl/|")
gold_sources=$(echo $sources)
gate_sources=$(echo $sources | sed "s|$(pwd)/$file|$(pwd)/$gate|")
cat > "$work/$id.eqy" <<EOF
[gold]
read -sv -I$include $gold_sources
prep -top $top
memory_map
opt_clean

[gate]
read -sv -I$include $gate_sources
prep -top $top
memory_map
opt_clean

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 20
engine smtbmc yices
EOF

status=0
(cd "$work" && eqy -f "$id.eqy") > "$work/eqy.log" 2>&1 || status=$?
if [ "$status" -eq 0 ] && grep -q 'Successfully proved designs equivalent' "$work/eqy.log"; then
  echo "$id equivalent"
  exit 0
fi
if grep -qi 'failed to prove\|not equivalent' "$work/eqy.log"; then
  echo "$id differs"
  exit 1
fi
no_verdict "no proof, see $work/eqy.log"
