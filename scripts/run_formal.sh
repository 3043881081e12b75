#!/usr/bin/env bash
# usage: run_formal.sh BUILD FORMAL_DIR
# Runs every SymbiYosys task of FORMAL_DIR. Only a PASS counts; a failed, undecided,
# timed-out or crashed run fails the target.
set -u
build=$1
dir=$2
limit=${FORMAL_TIMEOUT:-1800}
mkdir -p "$build"
failed=0
passed=0

for sby in "$dir"/*.sby; do
  name=$(basename "$sby" .sby)
  mode=$(awk '$1 == "mode" { print $2 }' "$sby")
  depth=$(awk '$1 == "depth" { print $2 }' "$sby")
  engine=$(awk 'found && NF { print; exit } /^\[engines\]/ { found = 1 }' "$sby")
  case $mode in
    bmc) bound="bounded, depth ${depth:-20}" ;;
    cover) bound="cover, depth ${depth:-20}" ;;
    prove) bound="unbounded (${engine})" ;;
    *) bound="mode $mode" ;;
  esac

  start=$(date +%s)
  timeout "$limit" sby -f -d "$build/$name" "$sby" > "$build/$name.log" 2>&1
  code=$?
  seconds=$(($(date +%s) - start))
  verdict=$(awk 'NR == 1 { print $1 }' "$build/$name/status" 2>/dev/null)

  if [ $code -eq 0 ] && [ "$verdict" = PASS ]; then
    echo "PASS formal $name, $bound, ${seconds}s"
    passed=$((passed + 1))
  else
    [ $code -eq 124 ] && verdict=TIMEOUT
    echo "FAIL formal $name, $bound: ${verdict:-no status} after ${seconds}s ($build/$name.log)"
    grep -E 'Assert failed|failed assertion|counterexample|ERROR' "$build/$name.log" | head -n 8 | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

if [ $((passed + failed)) -eq 0 ]; then
  echo "formal: no tasks in $dir"
  exit 1
fi
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
