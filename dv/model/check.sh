#!/usr/bin/env bash
# ============================================================================
# check.sh : build and run one model or one counterexample
# ============================================================================
# check.sh BUILD MODEL                 the model must finish with no error
# check.sh BUILD MODEL SWITCH MESSAGE  with SWITCH false it must end in MESSAGE
#
# MESSAGE may list alternatives separated by '|'. Variants run on one thread,
# so the search is breadth first and the shortest trace is reported. The
# shipped models use MODEL_THREADS threads, all cores when it is not set.
set -euo pipefail

build=$1
model=$2
switch=${3:-}
message=${4:-}
here=$(cd "$(dirname "$0")" && pwd)
rumur=${RUMUR:-rumur}
cc=${CC:-gcc}
limit=${MODEL_TIMEOUT:-300}
threads=${MODEL_THREADS:-}

command -v "$rumur" > /dev/null || { echo "FAIL $model: rumur not found"; exit 1; }
mkdir -p "$build"

# Variant source
if [ -n "$switch" ]; then
  name=${model}__${switch}
  sed -E "s/^(  ${switch} *: *)true;/\1false;/" "$here/$model.m" > "$build/$name.m"
  if ! grep -Eq "^  ${switch} *: *false;" "$build/$name.m"; then
    echo "FAIL $model: no switch $switch"
    exit 1
  fi
  options="--max-errors 1 --threads 1"
else
  name=$model
  cp "$here/$model.m" "$build/$name.m"
  options=${threads:+--threads $threads}
fi

# Verifier
"$rumur" --quiet $options --output "$build/$name.c" "$build/$name.m"
"$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

set +e
timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
status=$?
set -e
if [ $status -eq 124 ]; then
  echo "FAIL $name: ran past $limit s"
  exit 1
fi

states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' "$build/$name.log" | tail -1)

# Verdict
if [ -z "$switch" ]; then
  if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "PASS $name: $states"
    exit 0
  fi
  echo "FAIL $name: $(grep -A2 'following is the error trace' "$build/$name.log" | sed -n 3p | sed 's/^\s*//')"
  exit 1
fi
found=$(grep -A2 'following is the error trace' "$build/$name.log" | sed -n 3p | sed 's/^\s*//')
IFS='|' read -ra expected <<< "$message"
for one in "${expected[@]}"; do
  if [ -n "$found" ] && [ "$found" = "$one" ]; then
    echo "PASS $name: $found"
    exit 0
  fi
done
echo "FAIL $name: expected '$message', got '${found:-no error}'"
exit 1
