#!/usr/bin/env bash
# Applies each drawn fault to a copy of the tree and runs the test that must catch it.
# Usage: dv/mutants/run.sh UNIT...   (no argument: every unit in the table)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
work="$root/build/mutants"
[ -f "$table" ] || { echo "mutants: table missing"; exit 1; }
mkdir -p "$work"

killed=0; survived=0; waived=0; broken=0
while IFS=$'\t' read -r id unit file line class old new test waiver; do
  [ "$id" = id ] && continue
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$unit"; then continue; fi
  copy="$work/$id"
  rm -rf "$copy"; mkdir -p "$copy"
  (cd "$root" && cp -r Makefile rtl dv syn ucode include "$copy"/ 2>/dev/null)
  current=$(sed -n "${line}p" "$copy/$file" | sed 's|//.*||; s/[[:space:]]*$//; s/^[[:space:]]*//')
  if [ "$current" != "$old" ]; then
    echo "mutant $id: line $file:$line no longer matches, row must leave the table"
    broken=$((broken + 1)); continue
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$copy" -s "$(echo "$test" | sed 's/^unit-/build-unit-/')" BUILD="$copy/build" > "$copy/build.log" 2>&1; then
    echo "mutant $id ($unit $class): does not build, not a kill"
    broken=$((broken + 1)); continue
  fi
  if make -C "$copy" -s "$test" BUILD="$copy/build" > "$copy/run.log" 2>&1; then
    if [ -n "$waiver" ]; then
      echo "mutant $id ($unit $class): survived, waived: $waiver"; waived=$((waived + 1))
    else
      echo "mutant $id ($unit $class): SURVIVED $file:$line"; survived=$((survived + 1))
    fi
  else
    echo "mutant $id ($unit $class): killed by $test"; killed=$((killed + 1))
  fi
done < "$table"

echo "mutants: $killed passed, $survived failed"
echo "mutants detail: killed $killed, survived $survived, waived $waived, not built $broken"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
