#!/usr/bin/env bash
# usage: run_mutants.sh BUILD [TABLE] [PARALLEL]
# Applies each row of the mutant table to its own copy of the tree and runs the row's unit test.
# A row is killed only when the test fails, a bound checker reports %Error, or its cycle watchdog
# fires; a build error or a wall-clock time-out is reported and counts as not killed.
# BUILD_WRAPPER, if set, prefixes each mutant's build command (a job slot or lock command).
# UNIT_JOBS sets the compile jobs of each build. A row runs on the coverage build of its unit test,
# with the flags of make coverage, and every copy compiles through one object cache, so after the
# coverage builds of BASE_BUILD a mutant recompiles only the generated files that its change touches.
# A seed's wall-clock limit is LIMIT_FACTOR times the wall time of the unchanged test on that seed, and
# at least LIMIT_MIN seconds. That time is read from the passing run of make coverage in BASE_BUILD when
# it is newer than the simulator, and is otherwise measured here first. The limit only guards against a
# hang, because every unit testbench stops itself on its cycle watchdog well inside it.
# A waived row can neither fail nor pass the target, so it is only run with WAIVED=run.
set -u
build=${1:-build/mutants}
table=${2:-dv/mutants/mutants.tsv}
parallel=${3:-4}
root=$(pwd)
mkdir -p "$build"
base=${BASE_BUILD:-build}
factor=${LIMIT_FACTOR:-5}
minimum=${LIMIT_MIN:-600}
waived_rows=${WAIVED:-skip}
export CCACHE_DIR=${CCACHE_DIR:-$(realpath -m "$base")/ccache}

seeds_of() {
  if [ -f "$1/dv/unit/$2/seeds" ]; then cat "$1/dv/unit/$2/seeds"; else echo 1 2 3; fi
}

# wall time of the unchanged test on one seed, whole seconds, or nothing when it does not pass
baseline() {
  local test=$1 seed=$2 exe="$base/cov/unit/$1/Vtb_$1.bin" log="$base/cov/unit/$1/seed$2.log"
  if ! { [ "$(cat "$log.verdict" 2>/dev/null)" = pass ] && [ "$log" -nt "$exe" ]; }; then
    log="$build/base-$test.seed$seed.log"
    timeout 3600 "$exe" +verilator+rand+reset+2 +verilator+error+limit+100000 "+seed=$seed" \
      "+verilator+coverage+file+$build/base-$test.seed$seed.dat" > "$log" 2>&1 || return
    if ! grep -q '^TEST PASSED' "$log" || grep -q '%Error' "$log"; then return; fi
  fi
  awk '/walltime/ { for (i = 1; i < NF; i++) if ($i == "walltime") { printf "%d\n", $(i + 1) + 1; exit } }' "$log"
}

run_row() {
  local id=$1 file=$2 line=$3 operator=$4 test=$5 old=$6 new=$7
  local work="$build/m$id" result="$build/m$id.result"
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$root/dv" "$root/scripts" "$root/Makefile" "$work/"
  # a line that moved is found again by its text, when the text is unique in the file
  local current matches
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    matches=$(awk -v want="$old" '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text); if (text == want) print NR }' "$work/$file")
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      echo "GONE mutant $id ($file:$line no longer holds the drawn text)" > "$result"
      return
    fi
    line=$matches
  fi
  python3 - "$work/$file" "$line" "$new" <<'PY'
import sys
path, number, new = sys.argv[1], int(sys.argv[2]), sys.argv[3]
lines = open(path).read().split("\n")
indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  local built
  { time ${BUILD_WRAPPER:-} make -C "$work" BUILD=build UNIT_JOBS="${UNIT_JOBS:-2}" "build/cov/unit/$test/Vtb_$test.bin" > "$work/build.log" 2>&1; } 2> "$build/m$id.build.time"
  built=$?
  if [ $built -ne 0 ]; then
    echo "NOBUILD mutant $id ($file:$line)" > "$result"
    return
  fi
  local outcome=survived seed status wall limit
  for seed in $(seeds_of "$work" "$test"); do
    wall=$(awk -v seed="$seed" '$1 == seed { print $2 }' "$build/base-$test.times")
    if [ -z "$wall" ]; then
      outcome="unjudged, the unchanged test does not pass on seed $seed"
      break
    fi
    limit=$((factor * wall > minimum ? factor * wall : minimum))
    # The first %Error kills the row, so the run stops there instead of going on to the end of the test.
    (cd "$work" && timeout "$limit" "build/cov/unit/$test/Vtb_$test.bin" +verilator+rand+reset+2 \
      +verilator+error+limit+1 "+seed=$seed" > "run$seed.log" 2>&1)
    status=$?
    if [ $status -eq 124 ]; then
      outcome="timeout on seed $seed after $limit s"
      break
    fi
    if ! grep -q '^TEST PASSED' "$work/run$seed.log" || grep -q '%Error' "$work/run$seed.log"; then
      outcome="killed seed $seed"
      break
    fi
  done
  case $outcome in
    killed*) echo "KILLED mutant $id by $test, $outcome ($file:$line $operator)" > "$result" ;;
    timeout*) echo "TIMEOUT mutant $id ($file:$line): $outcome, wall-clock limit, not a kill" > "$result" ;;
    unjudged*) echo "UNJUDGED mutant $id ($file:$line): $outcome" > "$result" ;;
    *) echo "SURVIVED mutant $id ($file:$line $operator)" > "$result" ;;
  esac
  rm -rf "$work/build/cov/unit/$test/obj"
}

# the unchanged coverage builds of every unit test in the table fill the object cache
tests=$(awk -F'\t' 'NR > 1 && $1 != "" { print $6 }' "$table" | sort -u)
for test in $tests; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  ${BUILD_WRAPPER:-} make BUILD="$base" UNIT_JOBS="${UNIT_JOBS:-2}" "$base/cov/unit/$test/Vtb_$test.bin" \
    > "$build/base-$test.log" 2>&1 || echo "unchanged build of $test failed ($build/base-$test.log)" &
done
wait

# wall time of each unchanged test and seed, one "seed seconds" line a seed
for test in $tests; do
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  (
    for seed in $(seeds_of "$root" "$test"); do
      wall=$(baseline "$test" "$seed")
      [ -n "$wall" ] && echo "$seed $wall"
    done > "$build/base-$test.times"
    sed "s/^/$test seed /;s/\$/ s unchanged/" "$build/base-$test.times"
  ) &
done
wait

ids=()
while IFS=$'\t' read -r id file line class operator test old new; do
  [ "$id" = id ] && continue
  [ -z "$id" ] && continue
  ids+=("$id")
  rm -f "$build/m$id.time" "$build/m$id.build.time" "$build/m$id.err"
  if [ "$waived_rows" = skip ] && grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null; then
    echo "NOTRUN mutant $id ($file:$line)" > "$build/m$id.result"
    continue
  fi
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  (
    TIMEFORMAT="%0R %0U %0S"
    { time run_row "$id" "$file" "$line" "$operator" "$test" "$old" "$new" 2> "$build/m$id.err"; } 2> "$build/m$id.time"
  ) &
done < "$table"
wait

killed=0
survived=0
broken=0
waived=0
for id in "${ids[@]}"; do
  line=$(cat "$build/m$id.result" 2>/dev/null || echo "NORESULT mutant $id")
  if [ -s "$build/m$id.time" ]; then
    read -r wall user system < <(tail -n 1 "$build/m$id.time")
    build_user=0
    build_system=0
    [ -s "$build/m$id.build.time" ] && read -r wall build_user build_system < <(tail -n 1 "$build/m$id.build.time")
    line="$line, $((user + system)) s CPU, $((build_user + build_system)) s of it in the build"
  fi
  if grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null && ! [[ $line == KILLED* ]]; then
    echo "$line (waived: $(awk -v i="$id" '$1 == i { $1 = ""; print substr($0, 2) }' dv/mutants/waivers.txt))"
    waived=$((waived + 1))
    continue
  fi
  echo "$line"
  case $line in
    KILLED*) killed=$((killed + 1)) ;;
    GONE*|NOBUILD*) broken=$((broken + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done
echo "mutants: $killed killed, $survived not killed, $waived waived, $broken not built or gone"
echo "mutants: $killed passed, $survived failed"
[ "$survived" -eq 0 ] && [ "$broken" -eq 0 ]
