#!/usr/bin/env bash
# usage: run_flow.sh synth|pnr BUILD [UNIT] (UNIT_PARAMS sets reduced sizes)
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
    rm -f pnr_report.rpt
    "${flow[@]}" synth 2>&1 | tee flow.log
    stat=reports/asap7/$unit/base/synth_stat.txt
    [[ -f $stat ]] || { echo "PNR $unit failed: no synthesis statistics"; exit 1; }
    # yosys names the top module in the area line only when the unit has no submodules
    area=$(awk -v flat="Chip area for module '\\\\$unit':" '
      /Chip area for top module/ { top = $NF }
      index($0, flat) { own = $NF }
      END { print (top != "" ? top : own) }' "$stat")
    pins=$(awk -v top="=== $unit ===" '$0 == top { found = 1 } found && / port bits$/ { print $1; exit }' "$stat")
    [[ -n $area && -n $pins ]] || { echo "PNR $unit failed: no area or port count in $stat"; exit 1; }

    # the die edge must hold every port at about 8 pin slots per micron, so a unit
    # with wide ports and little logic gets a lower utilization than the default
    if [[ -z ${CORE_UTILIZATION:-} ]]; then
      CORE_UTILIZATION=$(awk -v area="$area" -v pins="$pins" 'BEGIN {
        side = pins / 32 + 2
        util = int(100 * area / (side * side))
        if (util > 40) util = 40
        if (util < 2) util = 2
        print util
      }')
      export CORE_UTILIZATION
    fi
    echo "layout $unit port bits $pins synthesis area $area core utilization $CORE_UTILIZATION"

    "${flow[@]}" finish 2>&1 | tee -a flow.log
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=7_pnr_report 2>&1 |
      tee -a flow.log
    [[ -f pnr_report.rpt ]] || { echo "PNR $unit failed: no layout report"; exit 1; }
    line=$(grep '^PNR ' pnr_report.rpt || true)
    num='-?[0-9.]+'
    if ! [[ $line =~ ^PNR\ $unit\ cells\ [0-9]+\ area_um2\ $num\ wns_ps\ $num\ tns_ps\ $num\ hold_ps\ $num\ drc\ [0-9]+\ routed\ [01]\ (pass|fail)$ ]]; then
      echo "PNR $unit failed: malformed summary '$line'"
      exit 1
    fi
    clock=$(grep '^CLOCK ' pnr_report.rpt || true)
    if ! [[ $clock =~ ^CLOCK\ $unit(\ (bc|wc)_(min|max)_ps\ $num){4}$ ]]; then
      echo "PNR $unit failed: malformed clock latency line '$clock'"
      exit 1
    fi
    echo "$line"
    echo "$clock"
    [[ $line == *' pass' ]]
    ;;
  *)
    echo "unknown stage $stage"
    exit 1
    ;;
esac
