#!/usr/bin/env bash
# Stands in for a coverage-built simulator under run_tests.sh. Each run writes its own data
# file, and a run that passes without writing one fails, so no run drops out of the merge.
set -u
dir=$(dirname "$0")
tag=$(basename "$0")
for arg in "$@"; do
  case $arg in
    +test=*) tag="$tag.${arg#+test=}" ;;
    +seed=*) tag="$tag.seed${arg#+seed=}" ;;
  esac
done
data="$dir/coverage/$tag.dat"
mkdir -p "$dir/coverage"
rm -f "$data"

"$0.bin" "$@" "+verilator+coverage+file+$data"
status=$?
if [ $status -eq 0 ] && [ ! -s "$data" ]; then
  echo "coverage data not written: $data"
  exit 1
fi
exit $status
