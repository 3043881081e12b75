#!/usr/bin/env bash
# usage: run_mutants.sh BUILD [TABLE] [PARALLEL]
# Applies each row of the mutant table to its own copy of the tree and runs the row's unit test.
# A row is killed only when the test fails, a bound checker reports %Error, or its cycle watchdog
# fires; a build error or a wall-clock time-out is reported and counts as not killed.
# BUILD_WRAPPER, if set, prefixes each mutant's build command (a job slot or lock command).
# UNIT_JOBS sets the compile jobs of each build. A row runs on the coverage build of its unit test,
# with the flags of make coverage, and every copy compiles through one object cache, so after the
# coverage builds of BASE_BUILD a mutant recompiles only the generated files that its change touches.
set -u
build=${1:-build/mutants}
table=${2:-dv/mutants/mutants.tsv}
parallel=${3:-4}
root=$(pwd)
mkdir -p "$build"
base=${BASE_BUILD:-build}
export CCACHE_DIR=${CCACHE_DIR:-$root/$base/ccache}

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
  if ! ${BUILD_WRAPPER:-} make -C "$work" BUILD=build UNIT_JOBS="${UNIT_JOBS:-2}" "build/cov/unit/$test/Vtb_$test.bin" > "$work/build.log" 2>&1; then
    echo "NOBUILD mutant $id ($file:$line)" > "$result"
    return
  fi
  local seeds="1 2 3" outcome=survived seed status
  [ -f "$work/dv/unit/$test/seeds" ] && seeds=$(cat "$work/dv/unit/$test/seeds")
  for seed in $seeds; do
    (cd "$work" && timeout 600 "build/cov/unit/$test/Vtb_$test.bin" +verilator+rand+reset+2 \
      +verilator+error+limit+100000 "+seed=$seed" > "run$seed.log" 2>&1)
    status=$?
    if [ $status -eq 124 ]; then
      outcome=timeout
      break
    fi
    if ! grep -q '^TEST PASSED' "$work/run$seed.log" || grep -q '%Error' "$work/run$seed.log"; then
      outcome="killed seed $seed"
      break
    fi
  done
  case $outcome in
    killed*) echo "KILLED mutant $id by $test, $outcome ($file:$line $operator)" > "$result" ;;
    timeout) echo "TIMEOUT mutant $id ($file:$line): wall-clock limit, not a kill" > "$result" ;;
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

ids=()
while IFS=$'\t' read -r id file line class operator test old new; do
  [ "$id" = id ] && continue
  [ -z "$id" ] && continue
  ids+=("$id")
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do wait -n; done
  run_row "$id" "$file" "$line" "$operator" "$test" "$old" "$new" &
done < "$table"
wait

killed=0
survived=0
broken=0
waived=0
for id in "${ids[@]}"; do
  line=$(cat "$build/m$id.result" 2>/dev/null || echo "NORESULT mutant $id")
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
