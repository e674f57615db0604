#!/usr/bin/env bash
# ============================================================================
# apply.sh : run one mutant of the table against its test
# ============================================================================
# Usage: dv/mutants/apply.sh ID
#        dv/mutants/apply.sh --base
#
# Copies rtl/ to build/mutants/ID/, applies row ID of dv/mutants/mutants.tsv
# to the copy, builds the testbench on it and runs the row's test. Prints
# one line, "ID killed", "ID survived" or "ID error REASON", and exits 0, 1
# or 3 accordingly. Only a failing test kills: a build error, a wall-clock
# time-out, a line that no longer matches or a test that the known failures
# list gives no verdict. With --base, builds the unchanged RTL in
# build/mutants/base with the rows' flags, which fills the compiler cache
# before the rows start, and runs nothing.
set -euo pipefail

cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
id=${1:-}
timeout_s=${MUTANT_TIMEOUT:-1800}
# The generated model takes most of a build's time at -O2 and about a sixth
# of it at -O0, while the tests named in the table still end well inside the
# time-out.
cflags=${MUTANT_CFLAGS:--O0 -std=c++17}

if [ -z "$id" ]; then
  echo "usage: dv/mutants/apply.sh ID | --base" >&2
  exit 2
fi

no_verdict() {
  echo "$id error $1"
  exit 3
}

# ----------------------------------------------------------------------------
# Compiler cache
# ----------------------------------------------------------------------------
# Every row compiles the same testbench sources with the same flags, so the
# objects come from a cache shared by the rows of one tree. The cache keys
# on the source, every header that it includes and the flags, so an object
# whose model headers the fault changed is compiled again. The generated
# model is compiled one file per object, not in concatenated groups, because
# a one-line fault changes only one or two of its files and every other
# object then comes from the cache.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$(pwd)/build/mutants/ccache}
fi
vflags="--output-groups 0"

# ----------------------------------------------------------------------------
# Unchanged build
# ----------------------------------------------------------------------------
if [ "$id" = --base ]; then
  id=base
  work=build/mutants/base
  rm -rf "$work"
  mkdir -p "$work"
  cp -R rtl "$work/rtl"
  if ! make -f dv/dv.mk --no-print-directory "$work/dv/obj_verilator/Vtb" \
       DV_FILELIST="$work/rtl/pk_slice.f" DV_BUILD="$work/dv" DV_JOBS="${MUTANT_BUILD_JOBS:-2}" \
       DV_CFLAGS="$cflags" DV_VFLAGS="$vflags" > "$work/build.log" 2>&1; then
    no_verdict "build failed, see $work/build.log"
  fi
  echo "base built"
  exit 0
fi

# ----------------------------------------------------------------------------
# Row
# ----------------------------------------------------------------------------
# shellcheck source=dv/mutants/fault.sh
. dv/mutants/fault.sh
fault_row apply.sh
[ -n "$test" ] || { echo "apply.sh: row $id names no test" >&2; exit 2; }

# A run that fails on the unchanged RTL kills nothing
if awk -v run="$test" '$1 == run { found = 1 } END { exit !found }' dv/tests/known_failures.txt; then
  no_verdict "test $test is a known failure"
fi

# ----------------------------------------------------------------------------
# Mutated copy
# ----------------------------------------------------------------------------
# The file list holds paths relative to itself, so the copy builds alone.
work=build/mutants/$id
rm -rf "$work"
mkdir -p "$work"
cp -R rtl "$work/rtl"
target=$work/$file
fault_apply "$target"

# ----------------------------------------------------------------------------
# Unit testbench
# ----------------------------------------------------------------------------
# A test named unit/UNIT:TEST runs on that unit's own testbench, in a copy of
# the tree that holds the mutated RTL.
case $test in
  unit/*:*)
    unit=${test#unit/}
    unit_test=${unit#*:}
    unit=${unit%%:*}
    var=$(echo "$unit" | tr '[:lower:]' '[:upper:]')
    tree=$work/tree
    mkdir -p "$tree"
    tar -cf - --exclude=./build --exclude=./.git . | tar -xf - -C "$tree"
    cp "$target" "$tree/$file"
    unit_build=$(pwd)/$work/unit
    case $unit in
      cod) status_file=$unit_build/results/house-$unit_test.status
           unit_args=(COD_CODES=house) ;;
      *)   status_file=$unit_build/results/$unit_test.status
           unit_args=() ;;
    esac
    unit_args+=("${var}_BUILD=$unit_build" "${var}_TESTS=$unit_test" "${var}_TIMEOUT=$timeout_s")
    if ! (cd "$tree" && make -f "dv/unit/$unit/$unit.mk" --no-print-directory "$unit-build" \
          "${unit_args[@]}") > "$work/build.log" 2>&1; then
      no_verdict "build failed, see $work/build.log"
    fi
    (cd "$tree" && make -f "dv/unit/$unit/$unit.mk" --no-print-directory "$status_file" \
      "${unit_args[@]}") > "$work/run.log" 2>&1 || true
    status=$(cat "$status_file" 2>/dev/null || echo missing)
    case $status in
      fail) echo "$id killed"; exit 0 ;;
      pass) echo "$id survived"; exit 1 ;;
      timeout) no_verdict "test $test ran past ${timeout_s} s" ;;
      *) no_verdict "test $test left no result, see $work/run.log" ;;
    esac
    ;;
esac

# ----------------------------------------------------------------------------
# Build and run
# ----------------------------------------------------------------------------
dv_args=(DV_FILELIST="$work/rtl/pk_slice.f" DV_BUILD="$work/dv" DV_TESTS="$test"
         DV_TIMEOUT="$timeout_s" DV_JOBS="${MUTANT_BUILD_JOBS:-2}" DV_CFLAGS="$cflags"
         DV_VFLAGS="$vflags")

if ! make -f dv/dv.mk --no-print-directory build-listed "${dv_args[@]}" > "$work/build.log" 2>&1; then
  no_verdict "build failed, see $work/build.log"
fi
make -f dv/dv.mk --no-print-directory run "${dv_args[@]}" > "$work/run.log" 2>&1 || true

status=$(cat "$work/dv/results/$test.status" 2>/dev/null || echo missing)
case $status in
  fail)
    echo "$id killed"
    exit 0
    ;;
  pass)
    echo "$id survived"
    exit 1
    ;;
  timeout)
    no_verdict "test $test ran past ${timeout_s} s"
    ;;
  *)
    no_verdict "test $test left no result, see $work/run.log"
    ;;
esac
