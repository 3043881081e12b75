#!/usr/bin/env bash
# usage: run_formal.sh BUILD FORMAL_DIR
# Runs every SymbiYosys task of FORMAL_DIR, FORMAL_JOBS at a time. Only a PASS counts; a failed,
# undecided, timed-out or crashed run fails the target.
set -u
build=$1
dir=$2
limit=${FORMAL_TIMEOUT:-1800}
jobs=${FORMAL_JOBS:-1}
mkdir -p "$build"
failed=0
passed=0

run_task() {
  local sby=$1 build=$2 limit=$3 name start code
  name=$(basename "$sby" .sby)
  start=$(date +%s)
  timeout "$limit" sby -f -d "$build/$name" "$sby" > "$build/$name.log" 2>&1
  code=$?
  echo "$code $(($(date +%s) - start))" > "$build/$name.exit"
}
export -f run_task

tasks=("$dir"/*.sby)
[ -e "${tasks[0]}" ] || tasks=()
for sby in "${tasks[@]}"; do
  rm -f "$build/$(basename "$sby" .sby).exit"
done
printf '%s\0' "${tasks[@]}" | xargs -0 -r -P "$jobs" -I{} bash -c 'run_task "$1" "$2" "$3"' _ {} "$build" "$limit"

for sby in "${tasks[@]}"; do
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

  read -r code seconds < "$build/$name.exit" 2>/dev/null || { code=none; seconds=0; }
  verdict=$(awk 'NR == 1 { print $1 }' "$build/$name/status" 2>/dev/null)

  if [ "$code" = 0 ] && [ "$verdict" = PASS ]; then
    echo "PASS formal $name, $bound, ${seconds}s"
    passed=$((passed + 1))
  else
    [ "$code" = 124 ] && verdict=TIMEOUT
    [ "$code" = none ] && verdict="no exit status"
    echo "FAIL formal $name, $bound: ${verdict:-no status} after ${seconds}s ($build/$name.log)"
    grep -E 'Assert failed|failed assertion|counterexample|ERROR' "$build/$name.log" 2>/dev/null | head -n 8 | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

if [ $((passed + failed)) -eq 0 ]; then
  echo "formal: no tasks in $dir"
  exit 1
fi
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
