#!/usr/bin/env bash
# Usage: dv/mutants/equiv.sh NAME ORIGINAL_ROOT FAULTY_ROOT WORK_DIR
set -uo pipefail
name=$1 gold=$2 gate=$3 work=$4
harness="$gold/dv/mutants/equiv/$name.sv"
[ -f "$harness" ] || { echo "equiv: no harness $harness"; exit 1; }
mkdir -p "$work"

# One side of the miter
read_side() {
  local root=$1 side=$2
  echo "read_slang --top cfe_eqv_$name $(sed "s|^|$root/|" "$root/rtl/cfe_ifu.f" | tr '\n' ' ') $root/rtl/common/fake*.sv $harness"
  echo "hierarchy -top cfe_eqv_$name"
  echo "proc; flatten; chformal -remove; memory -nomap; memory_map; opt -fast"
  echo "rename cfe_eqv_$name $side"
  echo "design -stash $side"
}

{
  printf '[options]\nmode prove\n\n[engines]\nabc scleanup; scorr; pdr\n\n[script]\n'
  read_side "$gold" gold
  read_side "$gate" gate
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
