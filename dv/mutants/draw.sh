#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw RTL lines and faults into the mutant table
# ============================================================================
# Usage: dv/mutants/draw.sh [COUNT [FILE:FIRST-LAST ...]]
#
# Draws COUNT lines (30 by default), half of them control and half data,
# from the unit files of rtl/pk_slice.f, and appends one row per line to
# dv/mutants/mutants.tsv. Lines already in the table are never drawn again.
# Line ranges limit the draw to those lines, for rows on the lines of one
# change.
set -euo pipefail

cd "$(dirname "$0")/../.."

count=${1:-30}
shift || true
ranges=("$@")
file_list=rtl/pk_slice.f
table=dv/mutants/mutants.tsv
seed_file=dv/mutants/seed

case $count in
  '' | *[!0-9]*) echo "draw.sh: COUNT must be a number" >&2; exit 2 ;;
esac
for range in "${ranges[@]}"; do
  [[ $range =~ ^[^:]+:[0-9]+-[0-9]+$ ]] ||
    { echo "draw.sh: $range is not FILE:FIRST-LAST" >&2; exit 2; }
  [ -f "${range%%:*}" ] || { echo "draw.sh: ${range%%:*} is missing" >&2; exit 2; }
done
for tool in shuf openssl awk; do
  command -v "$tool" >/dev/null || { echo "draw.sh: $tool is missing" >&2; exit 2; }
done

seed=$(tr -d '\n' < "$seed_file")
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# ----------------------------------------------------------------------------
# Random stream
# ----------------------------------------------------------------------------
# A byte stream fixed by the committed seed and a purpose, so every draw is
# repeatable on any machine.
random_stream() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass pass:"$seed:$1" \
    < /dev/zero 2>/dev/null
}

# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------
# Each operator changes the first place that it fits in the expression of a
# line: the condition of an if, else the right side of an assignment.
read -r -d '' operators <<'AWK' || true
function trim(s) {
  sub(/^ +/, "", s)
  sub(/ +$/, "", s)
  return s
}

function code_of(s,    p) {
  p = index(s, "//")
  return p > 0 ? substr(s, 1, p - 1) : s
}

function splice(s, p, n, r) {
  return substr(s, 1, p - 1) r substr(s, p + n)
}

function closing_paren(s, p,    i, c, d) {
  d = 0
  for (i = p; i <= length(s); i++) {
    c = substr(s, i, 1)
    if (c == "(") d++
    else if (c == ")" && --d == 0) return i
  }
  return 0
}

function prev_char(s, p) {
  while (p > 1 && substr(s, p - 1, 1) == " ") p--
  return p > 1 ? substr(s, p - 1, 1) : ""
}

function is_binary(s, p,    c) {
  c = prev_char(s, p)
  return c ~ /[A-Za-z0-9_)\]}']/
}

# Sets R_START, R_END and R_COND for the expression of line s.
function region(s,    p, q, i, c, depth, n) {
  R_COND = 0
  if (match(s, /(^|[^A-Za-z0-9_$])if *\(/)) {
    p = RSTART + RLENGTH - 1
    q = closing_paren(s, p)
    if (q == 0) return 0
    R_START = p + 1
    R_END = q - 1
    R_COND = 1
    return 1
  }
  n = length(s)
  depth = 0
  for (i = 1; i <= n; i++) {
    c = substr(s, i, 1)
    if (c ~ /[[({]/) depth++
    else if (c ~ /[])}]/) depth--
    else if (depth == 0 && c == "=") {
      if (substr(s, i + 1, 1) == "=") { i++; continue }
      if (substr(s, i - 1, 1) ~ /[!=>]/) continue
      R_START = i + 1
      R_END = n
      while (R_END > R_START && substr(s, R_END, 1) ~ /[ ;]/) R_END--
      return 1
    }
  }
  R_START = 1
  R_END = n
  return 1
}

# Returns the mutated line, or "" where the operator does not fit.
function mutate(s, op,    i, c, c2, depth, tok, j, k) {
  if (op == "drop-reset") return "// " s
  if (!region(s)) return ""
  if (op == "invert-cond") {
    if (!R_COND) return ""
    return substr(s, 1, R_START - 1) "!(" substr(s, R_START, R_END - R_START + 1) ")" substr(s, R_END + 1)
  }
  depth = 0
  for (i = R_START; i <= R_END; i++) {
    c = substr(s, i, 1)
    c2 = substr(s, i, 2)
    if (c == "[") {
      if (op == "bit-index" && match(substr(s, i), /^\[[0-9]+\]/)) {
        k = substr(s, i + 1, RLENGTH - 2) + 0
        return splice(s, i, RLENGTH, "[" (k > 0 ? k - 1 : k + 1) "]")
      }
      depth++
      continue
    }
    if (c == "]") { depth--; continue }
    if (depth > 0) continue
    if (op == "swap-eq") {
      if (c2 == "==" && substr(s, i + 2, 1) != "=" && substr(s, i - 1, 1) !~ /[=!<>]/) return splice(s, i, 2, "!=")
      if (c2 == "!=" && substr(s, i + 2, 1) != "=") return splice(s, i, 2, "==")
    } else if (op == "swap-logic") {
      if (c2 == "&&") return splice(s, i, 2, "||")
      if (c2 == "||") return splice(s, i, 2, "&&")
    } else if (op == "bound") {
      if (c2 == "<<" || c2 == ">>") { i += 2; while (substr(s, i, 1) ~ /[<>]/) i++; continue }
      if (c2 == "<=" || c2 == ">=") {
        if (substr(s, i + 2, 1) == "=") continue
        return splice(s, i, 2, c)
      }
      if ((c == "<" || c == ">") && substr(s, i - 1, 1) != "=") return splice(s, i, 1, c "=")
    } else if (op == "off-by-one" || op == "swap-arith") {
      if ((c == "+" || c == "-") && substr(s, i + 1, 1) != c && is_binary(s, i)) {
        if (op == "swap-arith") return splice(s, i, 1, c == "+" ? "-" : "+")
        tok = substr(s, i + 1)
        sub(/^ +/, "", tok)
        match(tok, /^[0-9A-Za-z_']+/)
        tok = substr(tok, 1, RLENGTH)
        if (tok ~ /^0*1$/ || tok ~ /^[0-9]*'[sS]?[bBdDhH]0*1$/) return splice(s, i, 1, c == "+" ? "-" : "+")
      }
    } else if (op == "swap-bitwise") {
      if ((c == "&" || c == "|") && substr(s, i + 1, 1) !~ /[&|]/ && substr(s, i - 1, 1) !~ /[&|~^]/ && is_binary(s, i))
        return splice(s, i, 1, c == "&" ? "|" : "&")
    } else if (op == "swap-const") {
      if ((substr(s, i, 4) == "1'b0" || substr(s, i, 4) == "1'b1") && substr(s, i - 1, 1) !~ /[0-9A-Za-z_']/)
        return splice(s, i, 4, substr(s, i, 4) == "1'b0" ? "1'b1" : "1'b0")
    }
  }
  return ""
}
AWK

# ----------------------------------------------------------------------------
# Unit files
# ----------------------------------------------------------------------------
# Wrappers, include files and the top level are left out.
units=()
while read -r entry; do
  case $entry in
    wrap/* | pk_slice.v | +* | '') ;;
    *.v) units+=("rtl/$entry") ;;
  esac
done < <(sed -e 's|//.*||' -e 's/^ *//' -e 's/ *$//' "$file_list")
if [ ${#units[@]} -eq 0 ]; then
  echo "draw.sh: $file_list lists no unit files" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
# Statements in always blocks and functions, and continuous assignments.
# Control lines hold an if or case, assign a state register or sit in a
# reset branch. Every other statement is data. Each candidate carries the
# operators that fit it.
awk -v operator_list="invert-cond swap-eq swap-logic bound off-by-one swap-arith swap-bitwise swap-const bit-index" "$operators"'
function count_word(s, w,    n, i, parts, k) {
  n = split(s, parts, /[^A-Za-z0-9_$]+/)
  k = 0
  for (i = 1; i <= n; i++) if (parts[i] == w) k++
  return k
}

FNR == 1 {
  block = ""
  depth = 0
  seen_begin = 0
  in_reset = 0
  in_comment = 0
}

{
  raw = $0
  code = code_of(raw)
  if (in_comment) {
    if (index(code, "*/") == 0) next
    in_comment = 0
    next
  }
  if (index(code, "/*") > 0) {
    if (index(code, "*/") == 0) in_comment = 1
    next
  }

  header = 0
  if (block == "" && code ~ /^ *always[ @(]/) {
    block = "always"; depth = 0; seen_begin = 0; in_reset = 0; header = 1
  } else if (block == "" && code ~ /^ *function[ ;]/) {
    block = "function"; depth = 0; seen_begin = 0; in_reset = 0; header = 1
  }

  ends = count_word(code, "end")
  begins = count_word(code, "begin")
  class = ""
  reset_line = 0

  if (block != "") {
    middle = depth - ends
    if (in_reset && middle < reset_depth) in_reset = 0
    depth = middle + begins
    if (begins > 0) seen_begin = 1

    statement = code
    gsub(/(^|[^A-Za-z0-9_])(begin|end|else|endcase|endfunction|default *:)([^A-Za-z0-9_]|$)/, " ", statement)
    statement = trim(statement)
    if (!header && statement != "" && code !~ /^ *(for|input|output|reg|wire|integer|localparam)[ (]/) {
      if (block == "always" && code ~ /if *\( *[!~] *rst/) {
        in_reset = 1
        reset_depth = depth
      } else if (in_reset) {
        class = "control"
        reset_line = (code ~ /^ *[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])? *<= *[^;]+; *$/)
      } else {
        lhs = code
        sub(/<?=.*/, "", lhs)
        if (code ~ /(^|[^A-Za-z0-9_])(if|case|casez|casex) *\(/ || lhs ~ /state/) class = "control"
        else class = "data"
      }
    }

    if (block == "function" && code ~ /(^|[^A-Za-z0-9_])endfunction([^A-Za-z0-9_]|$)/) block = ""
    else if (block == "always" && seen_begin && depth <= 0) block = ""
    else if (block == "always" && !seen_begin && !header && code ~ /;/) block = ""
  } else if (code ~ /^ *assign /) {
    class = "data"
  }

  if (class == "" || index(raw, "\t") > 0) next

  line = trim(code)
  ops = reset_line ? "drop-reset" : ""
  n = split(operator_list, list, " ")
  for (i = 1; i <= n; i++) {
    if (mutate(line, list[i]) != "") ops = ops (ops == "" ? "" : ",") list[i]
  }
  if (ops != "") printf "%s\t%s\t%d\t%s\n", class, FILENAME, FNR, ops
}
' "${units[@]}" > "$work/all"

if [ ${#ranges[@]} -eq 0 ]; then
  cp "$work/all" "$work/candidates"
else
  printf '%s\n' "${ranges[@]}" > "$work/ranges"
  awk -F'\t' '
    FILENAME == ARGV[1] {
      split($0, part, ":")
      split(part[2], bound, "-")
      file[FNR] = part[1]; first[FNR] = bound[1] + 0; last[FNR] = bound[2] + 0; n = FNR
      next
    }
    {
      for (i = 1; i <= n; i++) {
        if ($2 == file[i] && $3 >= first[i] && $3 <= last[i]) { print; next }
      }
    }
  ' "$work/ranges" "$work/all" > "$work/candidates"
fi

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs: each row is one fault that a test must catch, applied only to a copy by apply.sh."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\n'
  } > "$table"
fi

awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $3 ":" $4 }' "$table" > "$work/taken"
rows=$(wc -l < "$work/taken")

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
draw_class() {
  local class=$1 want=$2
  awk -F'\t' -v class="$class" '
    FILENAME == ARGV[1] { skip[$0] = 1; next }
    $1 == class && !(($2 ":" $3) in skip)
  ' "$work/taken" "$work/candidates" > "$work/pool.$class"
  local have
  have=$(wc -l < "$work/pool.$class")
  if [ "$have" -lt "$want" ]; then
    echo "draw.sh: only $have $class lines are left, $want wanted" >&2
    exit 1
  fi
  shuf -n "$want" --random-source=<(random_stream "$class:$rows") "$work/pool.$class"
}

control_count=$(((count + 1) / 2))
data_count=$((count - control_count))
{
  draw_class control "$control_count"
  draw_class data "$data_count"
} > "$work/drawn"

# Numbers follow the highest in the table, since a row whose line is gone
# leaves it.
id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
while IFS=$'\t' read -r class file line ops; do
  id=$((id + 1))
  name=$(printf 'm%02d' "$id")
  op=$(tr ',' '\n' <<< "$ops" | shuf -n 1 --random-source=<(random_stream "operator:$name"))
  old=$(sed -n "${line}p" "$file")
  unit=$(basename "$file" .v)
  unit=${unit#pk_}
  unit=${unit%%_*}
  awk -v id="$name" -v unit="$unit" -v file="$file" -v line="$line" -v op="$op" "$operators"'
    {
      code = trim(code_of($0))
      comment = substr($0, length(code_of($0)) + 1)
      new = mutate(code, op)
      if (new == "" || new == code) exit 1
      old = trim($0)
      new = trim(new " " comment)
      printf "%s\t%s\t%s\t%s\t%s\t%s\t\n", id, unit, file, line, old, new
    }
  ' <<< "$old" >> "$table"
  printf '%s  %-8s %-12s %s:%s\n' "$name" "$class" "$op" "$file" "$line"
done < "$work/drawn"
