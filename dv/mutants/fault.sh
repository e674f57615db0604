# ============================================================================
# fault.sh : table row and one-line fault, for apply.sh and prove.sh
# ============================================================================
# Sourced after the caller has set table and id and defined no_verdict.

# Sets file, line, old, new and test from row id, or exits 2 with no row
fault_row() {
  local caller=$1 row
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [ -n "$row" ] || { echo "$caller: no row $id in $table" >&2; exit 2; }
  IFS=$'\t' read -r _ _ file line old new test <<< "$row"
}

# Writes the row's new text over its line in a copy of its file, with the
# line's own indent
fault_apply() {
  local target=$1 current indent
  current=$(sed -n "${line}p" "$target" | sed -e 's/^ *//' -e 's/ *$//')
  [ "$current" = "$old" ] || no_verdict "line $file:$line no longer reads as the table's old text"

  indent=$(sed -n "${line}p" "$target" | sed -e 's/[^ ].*//')
  awk -v line="$line" -v text="$indent$new" 'NR == line { print text; next } { print }' \
    "$target" > "$target.new"
  mv "$target.new" "$target"
  if cmp -s "$file" "$target"; then
    no_verdict "the fault leaves $file unchanged"
  fi
}
