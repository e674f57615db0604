# ============================================================================
# miter.sh : sequential equivalence of one module in two trees
# ============================================================================
# Sourced from the repository root by dv/mutants/prove.sh and
# dv/formal/rev_equiv.sh, after the caller has set timeout_s and defined
# no_verdict.

miter_top=pk_slice

# Inputs of the module under proof that the check module holds low while
# reset is asserted and in the first clock after it, as the reset of the
# register that drives each one in the slice does. Empty for a proof with
# every input free after reset.
miter_held_low=${miter_held_low:-}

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
# Flattened parameter sets
# ----------------------------------------------------------------------------
# Usage: miter_flatten DIR SIDE
#
# Reads DIR/SIDE.il once and writes each parameter set listed in
# DIR/variants, with its submodules flattened into it, to DIR/vN/SIDE.il
# under its own name. The input ports of each set go to DIR/vN/ports.v.
# Only the sets and the modules below them are kept, and the run stops if
# the twelve levels taken leave a module below them out.
miter_flatten() {
  local dir=$1 side=$2 root variant index=0 below="" level
  root=$(cd "$dir" && pwd)
  for level in 1 2 3 4 5 6 7 8 9 10 11 12; do
    below="$below %s"
  done

  {
    echo "read_rtlil $root/$side.il"
    printf 'select -set sets'
    while IFS= read -r variant; do
      printf ' %s' "$variant"
    done < "$dir/variants"
    echo
    echo "select -set keep @sets$below"
    echo "select -assert-none @keep %s @keep %d"
    echo "delete @keep %n"
    echo "select -clear"
    echo "proc"
    echo "flatten @sets"
    echo "memory_map @sets"
    echo "opt_clean @sets"
    while IFS= read -r variant; do
      index=$((index + 1))
      mkdir -p "$dir/v$index"
      echo "select $variant$below"
      echo "write_rtlil -selected $root/v$index/$side.il"
      echo "select -clear"
      echo "tee -q -o $root/v$index/ports.v portlist -m $variant"
    done < "$dir/variants"
  } > "$dir/$side.flatten.ys"

  (cd "$dir" && yosys -q -l "$side.flatten.log" "$side.flatten.ys") > /dev/null 2>&1 ||
    no_verdict "flattening of the $side side failed, see $dir/$side.flatten.log"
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
# The two sides share every input. The check module holds the reset of both
# sides low in the first clock and asserts the outputs equal on every clock
# after it, so a proof holds for any reset length and any input sequence.
# Registers that neither side resets start from free values, and those that
# only the original resets are free on the other side. The miter is mapped
# to gates first, so that out-of-range selects show their undefined bits, and
# every undefined bit then becomes a free value of its own on each side,
# which can only make a proof harder.
#
# The miter has one clock, so every register becomes an AIGER latch of that
# clock, and a register on another clock or edge stops the model with no
# verdict. Asynchronous resets are rebuilt as logic on the register outputs
# (async2sync), which reads the reset as sampled at the clock. Registers
# without an initial value get a free input for it, and undriven bits a free
# input each. ABC first merges the signals of the two sides that it proves
# equal by induction over the reachable states (&scorr), which leaves the
# parts that the change reaches, and then proves the output unbounded by PDR
# with CTG generalization (pdr -nc). Only the status UNSAT that ABC writes
# counts as a proof, and SAT as a trace on which the outputs part, kept in
# vN/cex.aiw.
miter_prove() {
  local dir=$1 gold=$2 gate=$3 module=$4 variant index=0 run status

  miter_variants "$dir/$gold.modules" "$module" > "$dir/variants"
  [ -s "$dir/variants" ] || no_verdict "module $module is not instantiated under $miter_top"
  miter_flatten "$dir" "$gold"
  miter_flatten "$dir" "$gate"

  miter_proved=0
  miter_differs=0
  miter_undecided=0
  while IFS= read -r variant; do
    index=$((index + 1))
    run=$dir/v$index
    echo "$variant" > "$run/module"
    grep -q '^input \[0:0\] clk,\?$' "$run/ports.v" && grep -q '^input \[0:0\] rst_n,\?$' "$run/ports.v" ||
      no_verdict "$variant has no clk and rst_n inputs"
    for name in $miter_held_low; do
      grep -q "^input [^ ]* $name,\?\$" "$run/ports.v" || no_verdict "$variant has no input $name to hold low"
    done

    # Check module, reset in the first clock. A held input is low while the
    # reset is low and in the clock after it (settled low).
    awk -v held="$miter_held_low" '
      BEGIN { split(held, list, " "); for (k in list) hold[list[k]] = 1 }
      /^input / { name = $3; sub(/,$/, "", name); inputs[++n] = name; widths[n] = $2 }
      END {
        print "module pk_miter_check ("
        for (i = 1; i <= n; i++) printf "    input wire %s in_%s%s\n", widths[i], inputs[i], i < n ? "," : ""
        print ");"
        print "  reg  started = 1'\''b0;"
        print "  reg  settled = 1'\''b0;"
        print "  wire trigger;"
        print ""
        print "  always @(posedge in_clk) started <= 1'\''b1;"
        print "  always @(posedge in_clk) settled <= in_rst_n && started;"
        print ""
        print "  miter u_miter ("
        for (i = 1; i <= n; i++) {
          if (inputs[i] == "rst_n") printf "      .in_rst_n(in_rst_n && started),\n"
          else if (inputs[i] in hold) printf "      .in_%s((in_rst_n && started && settled) ? in_%s : 0),\n", inputs[i], inputs[i]
          else printf "      .in_%s(in_%s),\n", inputs[i], inputs[i]
        }
        print "      .trigger(trigger)"
        print "  );"
        print ""
        print "  always @* begin"
        print "    if (started) assert (!trigger);"
        print "  end"
        print "endmodule"
      }
    ' "$run/ports.v" > "$run/check.sv"

    # Miter and proof model
    cat > "$run/model.ys" <<EOF
read_rtlil $gold.il
rename $variant gold
design -stash gold
read_rtlil $gate.il
rename $variant gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten gold gate miter
hierarchy -top miter
techmap
opt -fast
setundef -anyseq
read -formal check.sv
prep -top pk_miter_check
flatten
async2sync
dffunmap
setundef -undriven -anyseq
techmap
aigmap
opt_clean
select -assert-none t:\$_DFF_P_ %ci:+[C] t:\$_DFF_P_ %d w:in_clk %d
select -assert-none t:\$_DFF_N_ t:\$_FF_
write_aiger -zinit model.aig
EOF
    if ! (cd "$run" && timeout "$timeout_s" yosys -q -l model.log model.ys) > /dev/null 2>&1; then
      no_verdict "proof model of $variant failed, see $run/model.log"
    fi

    # One bad-state property and no constraint
    read -r _ _ _ _ _ _ bad constraints _ < <(head -n 1 "$run/model.aig")
    [ "${bad:-0}" = 1 ] && [ "${constraints:-0}" = 0 ] ||
      no_verdict "proof model of $variant has ${bad:-0} properties and ${constraints:-0} constraints, see $run/model.log"

    # PDR takes sequential networks only, so an output that the merge has left
    # without registers is proved by CEC.
    (cd "$run" && timeout "$timeout_s" yosys-abc -c "read_aiger model.aig; strash; &get -n; &scorr; &put; write_aiger reduced.aig; pdr -nc -T $timeout_s; write_status status; write_cex -a cex.aiw") \
      > "$run/abc.log" 2>&1 || true
    status=$(awk '{ print $1; exit }' "$run/status" 2>/dev/null || echo missing)
    if [ "$status" = snl_UNK ] && [ "$(head -n 1 "$run/reduced.aig" | awk '{ print $4 }')" = 0 ]; then
      rm -f "$run/status"
      (cd "$run" && timeout "$timeout_s" yosys-abc -c "read_aiger reduced.aig; dprove -brmfij -V 0; write_status status") \
        >> "$run/abc.log" 2>&1 || true
    fi
    status=$(awk '{ print $1; exit }' "$run/status" 2>/dev/null || echo missing)
    echo "$status" > "$run/result"
    case $status in
      snl_UNSAT) miter_proved=$((miter_proved + 1)) ;;
      snl_SAT)   miter_differs=$((miter_differs + 1)); break ;;
      *)         miter_undecided=$((miter_undecided + 1)) ;;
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
