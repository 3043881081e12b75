#!/usr/bin/env bash
# usage: run_mutants.sh BUILD [TABLE]
# Applies each row of the mutant table to a copy of the tree and runs the row's unit test.
set -u
build=${1:-build/mutants}
table=${2:-dv/mutants/mutants.tsv}
root=$(pwd)
mkdir -p "$build"
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id file line class operator test old new; do
  [ "$id" = id ] && continue
  [ -z "$id" ] && continue
  work="$build/m$id"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$root/Makefile" "$work/"
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "GONE mutant $id ($file:$line no longer holds the drawn text)"
    broken=$((broken + 1))
    continue
  fi
  python3 - "$work/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  if ! make -C "$work" BUILD=build "build/unit/$test/Vtb_$test" > "$work/build.log" 2>&1; then
    echo "NOBUILD mutant $id ($file:$line)"
    broken=$((broken + 1))
    continue
  fi
  seeds="1 2 3"
  [ -f "$work/dv/unit/$test/seeds" ] && seeds=$(cat "$work/dv/unit/$test/seeds")
  outcome=survived
  for seed in $seeds; do
    log="$work/run$seed.log"
    (cd "$work" && timeout 600 "build/unit/$test/Vtb_$test" +verilator+rand+reset+2 +verilator+error+limit+100000 "+seed=$seed" > "run$seed.log" 2>&1)
    status=$?
    if [ $status -eq 124 ]; then
      outcome=timeout
      break
    fi
    if ! grep -q '^TEST PASSED' "$log"; then
      outcome=killed
      break
    fi
  done
  case $outcome in
    killed) echo "KILLED mutant $id by $test ($file:$line $operator)"; killed=$((killed + 1)) ;;
    timeout) echo "TIMEOUT mutant $id ($file:$line): wall-clock limit, not a kill"; survived=$((survived + 1)) ;;
    *) echo "SURVIVED mutant $id ($file:$line $operator)"; survived=$((survived + 1)) ;;
  esac
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken not built or gone"
echo "mutants: $killed passed, $survived failed"
[ "$survived" -eq 0 ]
