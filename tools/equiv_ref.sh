#!/bin/bash
# ============================================================================
# equiv_ref.sh : reference without constant or unread register bits
# ============================================================================
# Usage: equiv_ref.sh TOP DIR
# Reads DIR/in/rtl.v (from gatesyn ref) and DIR/in/stages/ladder.txt, and
# writes DIR/in/ref.v, DIR/constants.ys and DIR/constants.log. The copy of
# the ladder in DIR/in/stages is rewritten with flat names.
#
# Yosys proves each register bit constant by itself. The ladder only names
# the bits that synthesis removed as constants, so that the inductive proof
# (opt_dff -sat) runs on those alone, because on every register of a large
# unit it takes longer than the check. A bit that Yosys cannot prove stays
# in the reference and leaves the check without a pair, so it fails.
# Logic that no output reads goes too, as it does in synthesis.
#
# A bit that synthesis removed as unused can still feed logic in the
# reference whose result does not depend on it (the low bit of a sum that
# is only compared with an even bound, for example). Such a bit is cut to x,
# which the check takes as a free value, so the netlist must agree for
# every value of it and the cut can hide no difference.
set -euo pipefail

top=$1
dir=$2
ladder=$dir/in/stages/ladder.txt
script=$dir/constants.ys

# Flat names in the ladder
# After a synthesis with kept modules the ladder joins each kept instance to
# the names inside it with a slash, while the stages, the netlist and the
# reference use a dot. The slash is replaced first, or the patterns below
# select nothing and the removed constants stay in the reference.
sed -i -e '/^#/b' -e '/^stage\t/b' -e 's|/|.|g' "$ladder"

# Registers removed as constants, as selection patterns. The last bit index
# is dropped so that the word is named, and brackets match any character.
patterns=$(awk -F'\t' '$2 == "removed" && $6 ~ /^constant/ { print $1 }' "$ladder" |
  sed -e 's/\[[0-9]*\]$//' -e 's/[][]/?/g' | sort -u | sed -e 's/^/w:/' | tr '\n' ' ')

# Register bits removed as unused, as their words and as the bits alone
unused=$(awk -F'\t' '$2 == "removed" && $6 == "unused" { print $1 }' "$ladder" | sort -u)
unused_words=$(sed -e 's/\[[0-9]*\]$//' -e 's/[][]/?/g' <<< "$unused" | sort -u |
  sed -e '/^$/d' -e 's/^/w:/' | tr '\n' ' ')
unused_bits=$(sed -e 's/[][]/?/g' <<< "$unused" | sed -e '/^$/d' -e 's/^/w:/' | tr '\n' ' ')

{
  if [ -f "$dir/in/rtl.v.boxes" ]; then
    echo "read_verilog -lib $dir/in/rtl.v.boxes"
  fi
  echo "read_verilog -sv -icells $dir/in/rtl.v"
  echo "hierarchy -top $top"
  echo "opt_clean"

  # A constant register stage makes the next one constant only once it is
  # gone, so the passes are repeated for pipelines this deep.
  for round in 1 2 3 4 5 6; do
    echo "opt_dff -nodffe -nosdff"
    if [ -n "$patterns" ]; then
      echo "select -set removed $patterns"
      echo "opt_dff -nodffe -nosdff -sat @removed %ci1:+[Q]"
    fi
  done

  # Unused bits cut free
  if [ -n "$unused_bits" ]; then
    echo "splitnets $unused_words"
    echo "cutpoint -undef $unused_bits"
    echo "opt_clean"
  fi

  # Logic outside the input cone of the outputs, such as a register that
  # only feeds itself, and unread top bits of register words
  echo "select -set cone o:* %ci*"
  echo "delete t:* @cone %d"
  echo "wreduce t:*dff*"
  echo "opt_clean"
  echo "write_verilog -noattr -noexpr $dir/in/ref.v"
} > "$script"

yosys -q -l "$dir/constants.log" -s "$script" > /dev/null

# Constant register bits proved here and removed by synthesis
constant=$(grep -c '^Setting constant' "$dir/constants.log" || true)
echo "constant register bits: $constant proved in the reference," \
  "$(awk -F'\t' '$2 == "removed" && $6 ~ /^constant/' "$ladder" | wc -l) removed by synthesis"
if [ -n "$unused_bits" ]; then
  echo "unused register bits cut free in the reference: $(wc -l <<< "$unused")"
fi
