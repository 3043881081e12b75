#!/usr/bin/env bash
# usage: run_tests.sh unit BUILD UNIT...
#        run_tests.sh top BUILD TEST_LIST KNOWN_FAILURES [all|ci|regress]
# TEST_JOBS sets how many simulations run at once (default 4). The ci selection takes the line with
# the lowest seed of each test, and regress takes every other line.
set -u
kind=$1
build=$2
shift 2
jobs=${TEST_JOBS:-4}
passed=0
failed=0
expected_fail=0
unexpected_pass=0

# one simulation; its verdict goes into LOG.verdict. The raised error limit lets a run go on past a
# failed assertion, which then only prints %Error and still ends with status 0, so the log is searched too.
run_one() {
  local exe=$1 log=$2
  shift 2
  if timeout 900 "$exe" +verilator+rand+reset+2 +verilator+error+limit+100000 "$@" > "$log" 2>&1 &&
    grep -q '^TEST PASSED' "$log" && ! grep -q '%Error' "$log"; then
    echo pass > "$log.verdict"
  else
    echo fail > "$log.verdict"
  fi
}
export -f run_one

# name|exe|log|args lines, run with at most $jobs at once
launch() {
  tr '\n' '\0' | xargs -0 -r -P "$jobs" -I{} bash -c 'IFS="|" read -r exe log args <<< "$1"; run_one "$exe" "$log" $args' _ {}
}

if [ "$kind" = unit ]; then
  plan=()
  for unit in "$@"; do
    seeds="1 2 3"
    [ -f "dv/unit/$unit/seeds" ] && seeds=$(cat "dv/unit/$unit/seeds")
    for seed in $seeds; do
      plan+=("$unit $seed")
    done
  done
  for entry in "${plan[@]}"; do
    read -r unit seed <<< "$entry"
    rm -f "$build/unit/$unit/seed$seed.log.verdict"
    echo "$build/unit/$unit/Vtb_$unit|$build/unit/$unit/seed$seed.log|+seed=$seed"
  done | launch
  for entry in "${plan[@]}"; do
    read -r unit seed <<< "$entry"
    log="$build/unit/$unit/seed$seed.log"
    if [ "$(cat "$log.verdict" 2>/dev/null)" = pass ]; then
      echo "PASS unit $unit seed $seed"
      passed=$((passed + 1))
    else
      echo "FAIL unit $unit seed $seed ($log)"
      { grep -m 3 '%Error' "$log"; tail -n 5 "$log"; } 2>/dev/null | sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
else
  list=$1
  known=$2
  selection=${3:-all}
  case $selection in
    all | ci | regress) ;;
    *) echo "unknown selection: $selection"; exit 1 ;;
  esac
  mkdir -p "$build/top/logs"
  plan=()
  while read -r test seed; do
    plan+=("$test $seed")
  done < <(awk -v selection="$selection" '
    $1 == "" || $1 ~ /^#/ { next }
    { test[NR] = $1; seed[NR] = $2; if (!($1 in lowest) || $2 + 0 < lowest[$1] + 0) lowest[$1] = $2 }
    END {
      for (n = 1; n <= NR; n++) {
        if (!(n in test)) continue
        first = seed[n] == lowest[test[n]] && !(test[n] in taken)
        if (first) taken[test[n]] = 1
        if (selection == "all" || (selection == "ci") == first) print test[n], seed[n]
      }
    }' "$list")
  if [ ${#plan[@]} -eq 0 ]; then
    echo "top: no tests selected from $list"
    exit 1
  fi
  for entry in "${plan[@]}"; do
    read -r test seed <<< "$entry"
    rm -f "$build/top/logs/$test.$seed.log.verdict"
    echo "$build/top/Vtb_top|$build/top/logs/$test.$seed.log|+test=$test +seed=$seed"
  done | launch
  for entry in "${plan[@]}"; do
    read -r test seed <<< "$entry"
    log="$build/top/logs/$test.$seed.log"
    reason=$(awk -v t="$test" '$1 == t { $1 = ""; print substr($0, 2) }' "$known" 2>/dev/null)
    if [ "$(cat "$log.verdict" 2>/dev/null)" = pass ]; then
      if [ -n "$reason" ]; then
        echo "XPASS top $test seed $seed (listed as known failure: $reason)"
        unexpected_pass=$((unexpected_pass + 1))
      else
        echo "PASS top $test seed $seed"
      fi
      passed=$((passed + 1))
      grep '^METRIC' "$log" | sed 's/^/    /' || true
    elif [ -n "$reason" ]; then
      echo "XFAIL top $test seed $seed (known failure: $reason)"
      grep '^METRIC' "$log" | sed 's/^/    /' || true
      expected_fail=$((expected_fail + 1))
    else
      echo "FAIL top $test seed $seed ($log)"
      { grep -m 3 '%Error' "$log"; tail -n 8 "$log"; } 2>/dev/null | sed 's/^/    /'
      failed=$((failed + 1))
    fi
  done
fi

echo "$kind: $expected_fail known failures, $unexpected_pass unexpected passes"
echo "$kind: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
