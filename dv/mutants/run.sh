#!/usr/bin/env bash
# ============================================================================
# run.sh : run every mutant of the table that names a test
# ============================================================================
# Usage: dv/mutants/run.sh
#
# Runs apply.sh on each row with a test, and prove.sh on each row whose test
# is "proof" or "proof:MODULE", a few at a time, and ends with the line
# "N killed, P proved equivalent, M survived, K without verdict, W waived,
# not run". A row listed in waivers.tsv is known to survive, so it is not
# run: its line says so with the waiver's reason, and it is counted as
# waived. MUTANT_WAIVED=run runs those rows too, and then they may survive,
# and a proof that finds the outputs parting counts as a survivor. A row
# that names neither test nor proof has no verdict. Exits non-zero on any
# other survivor or any row without a verdict.
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
jobs=${MUTANT_JOBS:-4}
waived_mode=${MUTANT_WAIVED:-skip}
# The rows with the longest proof or run start first, so that the last rows
# to start are short and no slot is left idle at the end.
first=${MUTANT_FIRST:-m19 m14 m42 m28 m30 m27 m02 m20 m22 m12 m31}

case $waived_mode in
  skip | run) ;;
  *) echo "run.sh: MUTANT_WAIVED must be skip or run, not $waived_mode" >&2; exit 2 ;;
esac

is_waived() {
  [ -f "$waivers" ] && awk -F'\t' -v id="$1" '$1 == id { found = 1 } END { exit !found }' "$waivers"
}

ids=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $1 }' "$table")
[ -n "$ids" ] || { echo "run.sh: no rows in $table"; echo "0 killed, 0 proved equivalent, 0 survived, 0 without verdict, 0 waived, not run"; exit 1; }
skipped=
if [ "$waived_mode" = skip ]; then
  for id in $ids; do
    if is_waived "$id"; then skipped="$skipped $id"; fi
  done
fi
order=$(for id in $first; do printf '%s\n' $ids | grep -x "$id" || true; done
        for id in $ids; do case " $first " in *" $id "*) ;; *) echo "$id" ;; esac; done)
order=$(for id in $order; do case " $skipped " in *" $id "*) ;; *) echo "$id" ;; esac; done)

mkdir -p build/mutants

# Unchanged model, built while the first proofs run. The rows that build a
# model wait for it on a lock, so that they find the compiler cache filled
# and compile only the files that their fault changed.
exec 9> build/mutants/base.lock
flock -x 9
{
  dv/mutants/apply.sh --base > build/mutants/base.verdict 2>&1 || cat build/mutants/base.verdict
  flock -u 9
} &
base=$!
exec 9>&-

run_row() {
  local id=$1 test rc=0
  test=$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")
  case $test in
    '') echo "$id error the row names no test or proof" ;;
    proof | proof:*) dv/mutants/prove.sh "$id" || rc=$? ;;
    unit/*) dv/mutants/apply.sh "$id" || rc=$? ;;
    *) flock -s build/mutants/base.lock true; dv/mutants/apply.sh "$id" || rc=$? ;;
  esac
  prune_row "$id"
  return "$rc"
}

# Once a row has its verdict, its copy of the RTL, its built model and its
# proof netlists are deleted and its logs of up to 1 MB stay: a built model
# takes about 240 MB, and sixty of them would fill the disk of some machines.
# MUTANT_KEEP=1 keeps every file, for a look at one row.
prune_row() {
  local dir
  [ "${MUTANT_KEEP:-0}" = 1 ] && return 0
  for dir in "build/mutants/$1" "build/mutants/$1.proof"; do
    [ -d "$dir" ] || continue
    find "$dir" -type f \( ! -name '*.log' -o -size +1M \) -delete
    find "$dir" -mindepth 1 -depth -type d -empty -delete
  done
}
export -f run_row prune_row
export table
printf '%s\n' $order | xargs -P "$jobs" -I{} bash -c 'run_row {} > build/mutants/{}.verdict 2>&1 || true'
wait "$base" || true

killed=0; proved=0; survived=0; none=0; waived=0; bad=0
for id in $ids; do
  case " $skipped " in
    *" $id "*)
      reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")
      echo "$id waived, not run: $reason"
      waived=$((waived + 1))
      continue
      ;;
  esac
  verdict=$(tail -n 1 "build/mutants/$id.verdict")
  echo "$verdict"
  case $verdict in
    "$id killed") killed=$((killed + 1)) ;;
    "$id equivalent") proved=$((proved + 1)) ;;
    "$id survived" | "$id differs")
      survived=$((survived + 1))
      if ! is_waived "$id"; then
        bad=1
      fi
      ;;
    *) none=$((none + 1)); bad=1 ;;
  esac
done
echo "$killed killed, $proved proved equivalent, $survived survived, $none without verdict, $waived waived, not run"
exit "$bad"
