#!/usr/bin/env bash
# Applies each drawn fault to a copy of the tree and runs the test that must catch it.
# The rows of dv/mutants/mutants.tsv are deliberate test bugs, never part of the product.
# Usage: dv/mutants/run.sh UNIT...   (no argument: every unit in the table)
# A test column of equiv:NAME runs the proof dv/mutants/equiv/NAME.sv instead of a test.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants"
jobs=${MUTANT_JOBS:-4}
[ -f "$table" ] || { echo "mutants: table missing"; exit 1; }
mkdir -p "$work"
results="$work/results.$$.txt"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 class=$5 old=$6 new=$7 test=$8 waiver=$9
  local copy="$work/$id" current
  rm -rf "$copy"; mkdir -p "$copy"
  (cd "$root" && cp -r Makefile rtl dv syn ucode include "$copy"/)
  # A drawn line that later edits moved is followed by its text, if it is unique
  current=$(sed -n "${line}p" "$copy/$file" | sed 's|//.*||; s/[[:space:]]*$//; s/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    local matches
    matches=$(sed 's|//.*||; s/[[:space:]]*$//; s/^[[:space:]]*//' "$copy/$file" | grep -nxF -- "$old" | cut -d: -f1)
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      echo "gone $id $unit $class: $file no longer holds the drawn line once"; return
    fi
    line=$matches
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  # A test named equiv:NAME is a proof that the fault changes no output
  if [[ $test == equiv:* ]]; then
    if "$root/dv/mutants/equiv.sh" "${test#equiv:}" "$root" "$copy" "$copy/equiv" > "$copy/equiv.log" 2>&1; then
      echo "proved $id $unit $class: equivalent by $test"
      rm -rf "$copy/equiv"
    else
      echo "unproved $id $unit $class: $test did not pass ($(tail -n 1 "$copy/equiv.log"))"
    fi
    return
  fi
  if ! make -C "$copy" -s "build-$test" BUILD="$copy/build" JOBS=2 > "$copy/build.log" 2>&1; then
    echo "unbuilt $id $unit $class: $file:$line does not build, not a kill"; return
  fi
  if make -C "$copy" -s "$test" BUILD="$copy/build" > "$copy/run.log" 2>&1; then
    if [ -n "$waiver" ]; then
      echo "waived $id $unit $class: $waiver"
    elif grep -q "^$id " "$root/dv/mutants/known_survivors.txt" 2>/dev/null; then
      echo "known $id $unit $class: $file:$line survives, listed as a known issue"
    else
      echo "survived $id $unit $class: $file:$line"
    fi
  else
    echo "killed $id $unit $class: by $test"
  fi
  rm -rf "$copy/build"
}
# LONGEST FIRST
# Proofs start first and then the rows of the units whose tests take longest to
# build, so that no long job starts late and runs alone at the end.
slow_first=(equiv: unit-decode unit-uop_cache unit-dirp unit-useq unit-icache)
rank() {
  local i
  for i in "${!slow_first[@]}"; do
    [[ $1 == "${slow_first[$i]}"* ]] && { echo "$i"; return; }
  done
  echo "${#slow_first[@]}"
}

running=0
: > "$results"
while IFS=$'\t' read -r id unit file line class old new test waiver; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then continue; fi
  run_one "$id" "$unit" "$file" "$line" "$class" "$old" "$new" "$test" "$waiver" >> "$results" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done < <(tr -d '\r' < "$table" | while IFS= read -r row; do
  printf '%s\t%s\n' "$(rank "$(cut -f8 <<< "$row")")" "$row"
done | sort -s -t$'\t' -k1,1n | cut -f2-)
wait

sort -n -k2 "$results"
killed=$(grep -c '^killed' "$results")
survived=$(grep -c '^survived' "$results")
known=$(grep -c '^known' "$results")
proved=$(grep -c '^proved' "$results")
other=$(grep -vc '^killed\|^proved\|^survived\|^waived\|^known' "$results")
echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $known known survivors, $(grep -c '^waived' "$results") waived, $other not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ]
