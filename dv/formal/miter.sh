# ============================================================================
# miter.sh : sequential equivalence of one module in two trees
# ============================================================================
# Sourced from the repository root by dv/mutants/prove.sh and
# dv/formal/rev_equiv.sh, after the caller has set timeout_s and defined
# no_verdict.

miter_top=pk_slice

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# Usage: miter_elaborate DIR TREE NAME [PARAMETER=VALUE ...]
#
# Reads the RTL tree DIR/TREE by its own file list and elaborates it from the
# top, with the given top parameters, into DIR/NAME.il. DIR/NAME.modules
# lists every module that the elaboration made. The module under proof is
# therefore taken with the parameters of each of its instances and not with
# its defaults.
miter_elaborate() {
  local dir=$1 tree=$2 name=$3 sources setting chparam=""
  shift 3
  sources=$(sed -e 's|//.*||' -e 's/^ *//' -e 's/ *$//' "$dir/$tree/$miter_top.f" |
    grep '\.v$' | tr '\n' ' ')
  for setting in "$@"; do
    chparam="$chparam -chparam ${setting%%=*} ${setting#*=}"
  done
  {
    echo "read -sv -I$tree/include $(printf "$tree/%s " $sources)"
    echo "hierarchy -top $miter_top$chparam"
    echo "write_rtlil $name.il"
    echo "tee -q -o $name.modules ls"
  } > "$dir/$name.ys"
  (cd "$dir" && yosys -q -l "$name.log" "$name.ys") > /dev/null 2>&1 ||
    no_verdict "elaboration of the $name side failed, see $dir/$name.log"
}

# Usage: miter_variants MODULES MODULE
#
# Prints the name of every parameter set of MODULE in the list MODULES
miter_variants() {
  awk -v name="$2" '
    { sub(/^ +/, ""); sub(/ +$/, "") }
    $0 == name || $0 ~ ("\\\\" name "$") || index($0, "$paramod\\" name "\\") == 1
  ' "$1"
}

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
# Usage: miter_prove DIR GOLD GATE MODULE
#
# Proves every parameter set of MODULE in the elaboration DIR/GOLD.il equal
# to the same set in DIR/GATE.il, one folder DIR/vN each. Sets miter_count,
# miter_proved, miter_differs and miter_undecided, and miter_verdict to
# equal, differs or undecided. The first set found to differ ends the run.
#
# The two sides share every input. The first clock is assumed to be in reset
# and the outputs are asserted equal on every clock after it, so a proof
# holds for any reset length and any input sequence. Registers that neither
# side resets start from free values, and those that only the original
# resets are free on the other side. The miter is mapped to gates first,
# so that out-of-range selects show their undefined bits, and every undefined
# bit then becomes a free value of its own on each side, which can only make
# a proof harder.
miter_prove() {
  local dir=$1 gold=$2 gate=$3 module=$4 root variant index=0 run status
  root=$(cd "$dir" && pwd)

  miter_variants "$dir/$gold.modules" "$module" > "$dir/variants"
  [ -s "$dir/variants" ] || no_verdict "module $module is not instantiated under $miter_top"

  miter_proved=0
  miter_differs=0
  miter_undecided=0
  while IFS= read -r variant; do
    index=$((index + 1))
    run=$dir/v$index
    mkdir -p "$run"
    echo "$variant" > "$run/module"

    {
      echo "read_rtlil $root/$gold.il"
      echo "hierarchy -top $variant"
      echo "proc"
      echo "flatten"
      echo "memory_map"
      echo "opt_clean"
      echo "rename $variant gold"
      echo "design -stash gold"
      echo "read_rtlil $root/$gate.il"
      echo "hierarchy -top $variant"
      echo "proc"
      echo "flatten"
      echo "memory_map"
      echo "opt_clean"
      echo "rename $variant gate"
      echo "design -stash gate"
      echo "design -copy-from gold -as gold gold"
      echo "design -copy-from gate -as gate gate"
      echo "miter -equiv -flatten gold gate miter"
      echo "hierarchy -top miter"
      echo "techmap"
      echo "opt -fast"
      echo "setundef -anyseq"
      echo "write_rtlil miter.il"
      echo "tee -q -o ports.v portlist -m miter"
    } > "$run/miter.ys"
    if ! (cd "$run" && yosys -q -l miter.log miter.ys) > /dev/null 2>&1; then
      no_verdict "miter of $variant failed, see $run/miter.log"
    fi
    grep -q '^input \[0:0\] in_clk,\?$' "$run/ports.v" && grep -q '^input \[0:0\] in_rst_n,\?$' "$run/ports.v" ||
      no_verdict "$variant has no clk and rst_n inputs"

    awk '
      /^input / { name = $3; sub(/,$/, "", name); inputs[++n] = name; widths[n] = $2 }
      END {
        print "module pk_miter_check ("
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
    ' "$run/ports.v" > "$run/check.sv"

    cat > "$run/check.sby" <<EOF
[options]
mode prove
timeout $timeout_s

[engines]
abc pdr

[script]
read_rtlil miter.il
read -formal check.sv
prep -top pk_miter_check

[files]
miter.il
check.sv
EOF

    (cd "$run" && sby -f check.sby) > "$run/sby.log" 2>&1 || true
    status=$(awk '{ print $1; exit }' "$run/check/status" 2>/dev/null || echo missing)
    echo "$status" > "$run/result"
    case $status in
      PASS) miter_proved=$((miter_proved + 1)) ;;
      FAIL) miter_differs=$((miter_differs + 1)); break ;;
      *)    miter_undecided=$((miter_undecided + 1)) ;;
    esac
  done < "$dir/variants"
  miter_count=$index

  if [ "$miter_differs" -gt 0 ]; then
    miter_verdict=differs
  elif [ "$miter_undecided" -gt 0 ] || [ "$miter_proved" -ne "$miter_count" ]; then
    miter_verdict=undecided
  else
    miter_verdict=equal
  fi
}

# ----------------------------------------------------------------------------
# Proof with matched registers
# ----------------------------------------------------------------------------
# Usage: miter_prove_matched DIR GOLD GATE MODULE
#
# Proves every parameter set of MODULE as miter_prove does, but pairs the
# registers of the two sides by name and proves each pair and each output
# equal by induction over the pairs (equiv_make, equiv_simple -seq and
# equiv_induct -seq). A flattened name loses its instance path where no
# other name of its side is left the same, so a register keeps its pair
# when it moves into a submodule. Every register must otherwise keep its
# name. A cell left unproved gives no verdict, never a difference, because
# the method finds no trace. Sets the same variables as miter_prove.
miter_prove_matched() {
  local dir=$1 gold=$2 gate=$3 module=$4 root variant index=0 run side
  root=$(cd "$dir" && pwd)

  miter_variants "$dir/$gold.modules" "$module" > "$dir/variants"
  [ -s "$dir/variants" ] || no_verdict "module $module is not instantiated under $miter_top"

  miter_proved=0
  miter_differs=0
  miter_undecided=0
  while IFS= read -r variant; do
    index=$((index + 1))
    run=$dir/v$index
    mkdir -p "$run"
    echo "$variant" > "$run/module"

    # Each side flattened, with the names of its wires
    for side in "$gold" "$gate"; do
      {
        echo "read_rtlil $root/$side.il"
        echo "hierarchy -top $variant"
        echo "proc"
        echo "flatten"
        echo "memory_map"
        echo "async2sync"
        echo "opt_clean"
        echo "rename $variant $side"
        echo "write_rtlil $side.flat.il"
        echo "tee -q -o $side.wires select -list w:*"
      } > "$run/$side.ys"
      (cd "$run" && timeout "$timeout_s" yosys -q -l "$side.log" "$side.ys") > /dev/null 2>&1 ||
        no_verdict "flattening of the $side side of $variant failed, see $run/$side.log"
      awk -v side="$side" '
        { sub("^" side "/", ""); names[$0] = 1; list[++n] = $0 }
        END {
          for (i = 1; i <= n; i++) {
            name = list[i]
            if (name !~ /^[A-Za-z0-9_.]+$/ || name !~ /\./) continue
            short = name
            sub(/.*\./, "", short)
            if (short in names || short in taken) continue
            taken[short] = 1
            print "rename " name " " short
          }
        }
      ' "$run/$side.wires" > "$run/$side.rename"
    done

    {
      echo "read_rtlil $gold.flat.il"
      echo "cd $gold"
      cat "$run/$gold.rename"
      echo "cd"
      echo "read_rtlil $gate.flat.il"
      echo "cd $gate"
      cat "$run/$gate.rename"
      echo "cd"
      echo "equiv_make $gold $gate equiv"
      echo "hierarchy -top equiv"
      echo "equiv_simple -seq 5"
      echo "equiv_induct -seq 5"
      echo "tee -o status.txt equiv_status"
      echo "equiv_status -assert"
    } > "$run/equiv.ys"

    if (cd "$run" && timeout "$timeout_s" yosys -q -l equiv.log equiv.ys) > /dev/null 2>&1; then
      echo PASS > "$run/result"
      miter_proved=$((miter_proved + 1))
    else
      echo UNPROVED > "$run/result"
      miter_undecided=$((miter_undecided + 1))
    fi
  done < "$dir/variants"
  miter_count=$index

  if [ "$miter_undecided" -gt 0 ] || [ "$miter_proved" -ne "$miter_count" ]; then
    miter_verdict=undecided
  else
    miter_verdict=equal
  fi
}
