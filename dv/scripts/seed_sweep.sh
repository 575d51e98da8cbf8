#!/bin/sh
prefix=$1
first=$2
count=$3
shift 3
mkdir -p "$(dirname "$prefix")"

run_one() {
  s=$1
  shift
  "$@" +seed=$s +verilator+seed+$s > "$prefix.$s.log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^PASS' "$prefix.$s.log"; then echo pass > "$prefix.$s.result"
  else echo fail > "$prefix.$s.result"; fi
}

last=$((first + count - 1))
s=$first
while [ $s -le $last ]; do
  run_one $s "$@" &
  if [ $((s + 1)) -le $last ]; then run_one $((s + 1)) "$@" & fi
  wait
  s=$((s + 2))
done

pass=0
fail=0
s=$first
while [ $s -le $last ]; do
  r=$(cat "$prefix.$s.result" 2>/dev/null || echo fail)
  line=$(grep -h -m 1 -E '^(PASS|FAIL)' "$prefix.$s.log" 2>/dev/null | cut -c1-220)
  [ -n "$line" ] || line="no result line"
  echo "seed $s: $line"
  grep -h -E '^\[tb\] (drop|early commits|[0-9]+ P2 overrides|[0-9]+ cycles)' "$prefix.$s.log" \
    2>/dev/null | sed 's/^/  /'
  if [ "$r" = pass ]; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
  s=$((s + 1))
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
