#!/usr/bin/env bash
# usage: run_flow.sh synth|pnr BUILD [UNIT]
set -euo pipefail

stage=$1
build=$(realpath -m "$2")
unit=${3:-${UNIT:-qs_timing_engine}}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

# rtl/qs.f first, then the synthesis-only list without repeats
files=$(cat "$root/rtl/qs.f" "$root/syn/syn.f" | sed -e 's/#.*//' -e 's/\s*$//' | grep -v '^$' |
  awk '!seen[$0]++' | sed "s|^|$root/|" | tr '\n' ' ')

mkdir -p "$build/$unit"
cd "$build/$unit"
export TMPDIR=/tmp
export QS_ROOT=$root
export UNIT=$unit
export UNIT_FILES=$files
export NUM_CORES=${NUM_CORES:-4}
export WORK_HOME=$PWD
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk")
# the picks of stage two fan out into every bank of the timing engine, and mapping only buffers
# a net whose loads it can see, so the issue loop is synthesized flat; its loop nets are kept
if [[ $unit == qs_issue_loop ]]; then
  export QS_LOOP_NETS='il_te_*'
  flow+=(SYNTH_HIERARCHICAL=0)
fi

case $stage in
  synth)
    "${flow[@]}" synth 2>&1 | tee flow.log
    rm -f synth_timing.rpt
    "${flow[@]}" run RUN_SCRIPT="$root/syn/synth_timing.tcl" RUN_LOG_NAME_STEM=1_3_synth_timing 2>&1 |
      tee -a flow.log
    [[ -f synth_timing.rpt ]] || { echo "SYNTH $unit failed: no timing report"; exit 1; }
    line=$(grep '^SYNTH ' synth_timing.rpt || true)
    if ! [[ $line =~ ^SYNTH\ $unit\ cells\ [0-9]+\ wns_ps\ -?[0-9.]+\ tns_ps\ -?[0-9.]+$ ]]; then
      echo "SYNTH $unit failed: malformed summary '$line'"
      exit 1
    fi
    echo "$line"
    if [[ -n ${QS_LOOP_NETS:-} ]]; then
      grep '^LOOP ' synth_timing.rpt || { echo "SYNTH $unit failed: no issue loop path"; exit 1; }
    fi
    ;;
  pnr)
    "${flow[@]}" finish 2>&1 | tee flow.log
    ;;
  *)
    echo "unknown stage $stage"
    exit 1
    ;;
esac
