#!/usr/bin/env bash
# usage: run_tests.sh unit BUILD UNIT...
#        run_tests.sh top BUILD TEST_LIST KNOWN_FAILURES
set -u
kind=$1
build=$2
shift 2
passed=0
failed=0
expected_fail=0
unexpected_pass=0
failures=()

run_one() {
  local name=$1 exe=$2 log=$3
  shift 3
  if timeout 900 "$exe" +verilator+rand+reset+2 +verilator+error+limit+100000 "$@" > "$log" 2>&1 && grep -q '^TEST PASSED' "$log"; then
    return 0
  fi
  return 1
}

if [ "$kind" = unit ]; then
  for unit in "$@"; do
    seeds="1 2 3"
    [ -f "dv/unit/$unit/seeds" ] && seeds=$(cat "dv/unit/$unit/seeds")
    for seed in $seeds; do
      log="$build/unit/$unit/seed$seed.log"
      if run_one "$unit" "$build/unit/$unit/Vtb_$unit" "$log" "+seed=$seed"; then
        echo "PASS unit $unit seed $seed"
        passed=$((passed + 1))
      else
        echo "FAIL unit $unit seed $seed ($log)"
        tail -n 5 "$log" | sed 's/^/    /'
        failed=$((failed + 1))
        failures+=("$unit:$seed")
      fi
    done
  done
else
  list=$1
  known=$2
  mkdir -p "$build/top/logs"
  while read -r test seed rest; do
    case "$test" in ''|'#'*) continue ;; esac
    log="$build/top/logs/$test.$seed.log"
    reason=$(awk -v t="$test" '$1 == t { $1 = ""; print substr($0, 2) }' "$known" 2>/dev/null)
    if run_one "$test" "$build/top/Vtb_top" "$log" "+test=$test" "+seed=$seed"; then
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
      tail -n 8 "$log" | sed 's/^/    /'
      failed=$((failed + 1))
      failures+=("$test:$seed")
    fi
  done < "$list"
fi

echo "$kind: $expected_fail known failures, $unexpected_pass unexpected passes"
echo "$kind: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
