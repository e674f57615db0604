#!/usr/bin/env bash
# ============================================================================
# rev_equiv.sh : one module against an earlier revision, from reset
# ============================================================================
# Usage: dv/formal/rev_equiv.sh REV MODULE [PARAMETER=VALUE ...]
#
# Proves MODULE of the working tree's rtl/ and MODULE of rtl/ in git
# revision REV sequentially equal from reset, unbounded, with the miter of
# dv/mutants/prove.sh. Both trees are elaborated from the top with its
# default parameters and, when top parameters are given, once more with
# them, and every parameter set of MODULE in either elaboration is proved.
# The module must be in the default build.
# REV_EQUIV_METHOD=matched proves with the registers of both sides paired by
# name instead of the miter, for a change that keeps every register name.
# REV_EQUIV_LATER=REV2 takes the later side from revision REV2 instead of
# the working tree.
# Prints "MODULE equal to REV" and exits 0 only when every set is proved.
# A trace on which the outputs part prints "MODULE differs from REV" (exit
# 1). Anything else, such as an undecided or timed-out proof, a tool error
# or an unknown revision, prints "MODULE error REASON" (exit 3).
set -euo pipefail

cd "$(dirname "$0")/../.."

rev=${1:-}
module=${2:-}
timeout_s=${REV_EQUIV_TIMEOUT:-1200}
method=${REV_EQUIV_METHOD:-miter}
later=${REV_EQUIV_LATER:-}
[ -n "$rev" ] && [ -n "$module" ] ||
  { echo "usage: dv/formal/rev_equiv.sh REV MODULE [PARAMETER=VALUE ...]" >&2; exit 2; }
shift 2

no_verdict() {
  echo "$module error $1"
  exit 3
}

case $method in
  miter | matched) ;;
  *) no_verdict "unknown method $method" ;;
esac

for tool in git yosys yosys-abc timeout; do
  command -v "$tool" >/dev/null || no_verdict "$tool is not on PATH"
done

# shellcheck source=dv/formal/miter.sh
. dv/formal/miter.sh

# ----------------------------------------------------------------------------
# Both trees
# ----------------------------------------------------------------------------
# The earlier side is taken from the revision's own rtl/, file list
# included, and the later side from the working tree as it stands.
commit=$(git rev-parse --verify --quiet "$rev^{commit}") ||
  no_verdict "$rev is not a revision of this repository"

work=build/rev_equiv/$module
rm -rf "$work"
mkdir -p "$work/gold"
git archive --format=tar "$commit:rtl" | tar -xf - -C "$work/gold" ||
  no_verdict "rtl/ of $rev could not be read"
if [ -n "$later" ]; then
  later_commit=$(git rev-parse --verify --quiet "$later^{commit}") ||
    no_verdict "$later is not a revision of this repository"
  mkdir -p "$work/gate"
  git archive --format=tar "$later_commit:rtl" | tar -xf - -C "$work/gate" ||
    no_verdict "rtl/ of $later could not be read"
else
  cp -R rtl "$work/gate"
fi

# ----------------------------------------------------------------------------
# Elaboration and proof of each build
# ----------------------------------------------------------------------------
builds=(default)
[ $# -eq 0 ] || builds+=(given)

sets=0
for build in "${builds[@]}"; do
  if [ "$build" = default ]; then
    settings=()
  else
    settings=("$@")
  fi
  mkdir -p "$work/$build"
  ln -s ../gold "$work/$build/gold"
  ln -s ../gate "$work/$build/gate"
  miter_elaborate "$work/$build" gold gold ${settings[@]+"${settings[@]}"}
  miter_elaborate "$work/$build" gate gate ${settings[@]+"${settings[@]}"}

  # A module that the given parameters leave out has nothing to prove in
  # that build. A parameter set on one side only would go unproved, so it
  # gives no verdict.
  miter_variants "$work/$build/gold.modules" "$module" > "$work/$build/gold.variants"
  miter_variants "$work/$build/gate.modules" "$module" > "$work/$build/gate.variants"
  if [ ! -s "$work/$build/gold.variants" ] && [ ! -s "$work/$build/gate.variants" ] &&
    [ "$build" != default ]; then
    echo "$build parameters: $module is not in this build"
    continue
  fi
  cmp -s "$work/$build/gold.variants" "$work/$build/gate.variants" ||
    no_verdict "the parameter sets of $module differ between $rev and the working tree"
  if [ "$method" = matched ]; then
    miter_prove_matched "$work/$build" gold gate "$module"
  else
    miter_prove "$work/$build" gold gate "$module"
  fi

  case $miter_verdict in
    equal)
      echo "$build parameters: $miter_proved of $miter_count parameter sets proved"
      sets=$((sets + miter_count))
      ;;
    differs)
      echo "$module differs from $rev, see $work/$build"
      exit 1
      ;;
    *)
      no_verdict "$miter_undecided of $miter_count parameter sets undecided, see $work/$build"
      ;;
  esac
done

[ "$sets" -gt 0 ] || no_verdict "no parameter set of $module was proved"
echo "$module equal to $rev"
exit 0
