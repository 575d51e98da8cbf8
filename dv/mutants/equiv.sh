#!/usr/bin/env bash
# Usage: dv/mutants/equiv.sh NAME ORIGINAL_ROOT FAULTY_ROOT WORK_DIR
set -uo pipefail
name=$1 gold=$2 gate=$3 work=$4
harness="$gold/dv/mutants/equiv/$name.sv"
[ -f "$harness" ] || { echo "equiv: no harness $harness"; exit 1; }
mkdir -p "$work"

# One side of the miter, kept as RTLIL for the proof and as a netlist for the compare
read_side() {
  local root=$1 side=$2
  echo "read_slang --top cfe_eqv_$name $(sed "s|^|$root/|" "$root/rtl/cfe_ifu.f" | tr '\n' ' ') $root/rtl/common/fake*.sv $harness"
  echo "hierarchy -top cfe_eqv_$name"
  echo "proc; flatten; hierarchy -top cfe_eqv_$name"
  echo "chformal -remove; memory -nomap; memory_map; opt -fast"
  echo "rename cfe_eqv_$name $side"
  echo "write_rtlil $work/$side.il"
  echo "rename $side cfe_eqv_$name"
  echo "opt; opt_clean -purge"
  echo "write_verilog -noattr $work/$side.v"
}

# SIDES
for side in gold gate; do
  root=$gold
  [ $side = gate ] && root=$gate
  read_side "$root" $side > "$work/$side.ys"
  yosys -q -l "$work/$side.log" -s "$work/$side.ys" > /dev/null 2>&1 &
done
fail=0
wait -n || fail=1
wait -n || fail=1
[ $fail -eq 0 ] && [ -s "$work/gold.v" ] && [ -s "$work/gate.v" ] || { echo "equiv $name: ERROR (synthesis)"; exit 1; }

# IDENTICAL NETLISTS
# A fault that synthesis folds away leaves the netlist unchanged, and needs no engine.
if cmp -s "$work/gold.v" "$work/gate.v"; then
  echo "equiv $name: PASS (identical netlists)"
  exit 0
fi

# MITER
{
  printf '[options]\nmode prove\n\n[engines]\nabc scleanup; scorr; pdr\n\n[script]\n'
  for side in gold gate; do
    echo "read_rtlil $work/$side.il"
    echo "design -stash $side"
  done
  echo "design -copy-from gold -as gold gold"
  echo "design -copy-from gate -as gate gate"
  echo "miter -equiv -flatten -make_assert gold gate miter"
  echo "hierarchy -top miter"
  # Every flop starts at zero in both copies so that they share their first
  # state. Reset is a free input, and the inputs may run both before a reset.
  echo "zinit -all"
} > "$work/$name.sby"

cd "$work" && timeout 3600 sby -f "$name.sby" > "$name.log" 2>&1
status=$(awk '{print $1}' "$work/$name/status" 2>/dev/null)
echo "equiv $name: ${status:-ERROR}"
[ "$status" = PASS ]
