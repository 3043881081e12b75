#!/usr/bin/env bash
# usage: run_flow.sh synth|pnr|hash BUILD [UNIT] (UNIT_PARAMS sets parameters, as for reduced sizes)
set -euo pipefail

stage=$1
build=$(realpath -m "$2")
unit=${3:-${UNIT:-qs_timing_engine}}
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

# a variable on the make command line (make synth UNIT=qs_ddrc) reaches the flow through
# MAKEFLAGS and would override the unit exported below, so the flow sees the environment only
unset MAKEFLAGS MAKEOVERRIDES MFLAGS

# rtl/qs.f first, then the synthesis-only list without repeats
files=$(cat "$root/rtl/qs.f" "$root/syn/syn.f" | sed -e 's/#.*//' -e 's/\s*$//' | grep -v '^$' |
  awk '!seen[$0]++' | sed "s|^|$root/|" | tr '\n' ' ')

# a unit synthesized with parameters gets a folder of its own (qs_host_port__PORT_ID_1)
params=${UNIT_PARAMS:-}
folder=$unit
if [[ $stage == synth && -n $params ]]; then
  folder=$unit$(printf '__%s_%s' $params)
fi

# a netlist is reused only while this hash of its sources, config, parameters and tools holds
source_hash() {
  {
    for file in $files "$root/syn/config.mk" "$root/syn/constraint.sdc" "$root/syn/io_budget.tcl"; do
      sha256sum < "$file"
    done
    echo "$1 $2"
    yosys -V
  } | sha256sum | cut -d' ' -f1
}

# the whole controller goes bottom-up: each unit and parameter set once, then the
# top level with the units as black boxes, then OpenSTA on all the netlists linked
if [[ $stage == synth && $unit == qs_ddrc ]]; then
  top=$build/qs_ddrc
  mkdir -p "$top"
  summary=$top/units.txt
  : > "$summary"
  # longest first, so that parallel runs end close together
  units=(
    qs_scheduler qs_cmd_queue qs_issue_loop qs_ecc "qs_read_return PORT_ID 3" "qs_read_return PORT_ID 1"
    "qs_read_return PORT_ID 2" "qs_read_return PORT_ID 0" qs_refresh_rh qs_ras qs_qos_admit qs_phy_if
    "qs_host_port PORT_ID 0" "qs_host_port PORT_ID 2" "qs_host_port PORT_ID 3" qs_regs
    "qs_host_port PORT_ID 1" "qs_init_power SC_ID 1" "qs_init_power SC_ID 0"
  )
  # SYNTH_JOBS unit runs at once, except the full-size scheduler, which runs alone
  parallel=${SYNTH_JOBS:-1}
  alone=qs_scheduler
  unit_dir() {
    local dir=$build/$1
    [[ -z $2 ]] || dir=$dir$(printf '__%s_%s' $2)
    echo "$dir"
  }
  declare -A origin
  for entry in "${units[@]}"; do
    read -r name params <<< "$entry"
    dir=$(unit_dir "$name" "$params")
    rm -f "$dir.status"
    if [[ -f $dir/sources.sha256 && -f $dir/synth_timing.rpt &&
      $(cat "$dir/sources.sha256") == $(source_hash "$name" "$params") ]]; then
      origin[$dir]=reused
      continue
    fi
    origin[$dir]=built
    mkdir -p "$dir"
    limit=$parallel
    [[ $name != "$alone" ]] || limit=1
    while (($(jobs -rp | wc -l) >= limit)); do
      wait -n || true
    done
    (
      status=0
      UNIT_PARAMS=$params /usr/bin/time -f '%e %M' -o "$dir.time" "$root/syn/run_flow.sh" synth "$build" "$name" \
        > "$dir.log" 2>&1 || status=$?
      echo $status > "$dir.status"
    ) &
    if [[ $name == "$alone" ]]; then
      wait
    fi
  done
  wait

  failed=0
  for entry in "${units[@]}"; do
    read -r name params <<< "$entry"
    dir=$(unit_dir "$name" "$params")
    if [[ ${origin[$dir]} == built && $(cat "$dir.status" 2> /dev/null) != 0 ]]; then
      tail -n 20 "$dir.log"
      echo "SYNTH qs_ddrc failed: $name $params"
      failed=1
    fi
  done
  ((failed == 0)) || exit 1

  links=()
  for entry in "${units[@]}"; do
    read -r name params <<< "$entry"
    dir=$(unit_dir "$name" "$params")
    # run time and peak memory of the flow's synthesis steps, from their own logs
    read -r seconds peak_kb < <(awk '/^Elapsed time:/ {
        elapsed = $3; sub(/\[.*$/, "", elapsed)
        n = split(elapsed, part, ":"); t = 0
        for (i = 1; i <= n; i++) t = t * 60 + part[i]
        total += t; kb = $NF; sub(/KB\.$/, "", kb); if (kb + 0 > peak) peak = kb + 0 }
      END { printf "%d %d\n", total, peak }' "$dir"/logs/asap7/"$name"/base/1_*.log)
    line=$(grep '^SYNTH ' "$dir/synth_timing.rpt")
    echo "UNIT $(basename "$dir") ${origin[$dir]} ${line#SYNTH $name } seconds $seconds peak_mb $((peak_kb / 1024))" |
      tee -a "$summary"
    netlist=$dir/results/asap7/$name/base/1_2_yosys.v
    if [[ $params == *_ID* ]]; then
      links+=("$name:${params##* }=$netlist")
    else
      links+=("$name=$netlist")
    fi
  done

  cd "$top"
  export TMPDIR=/tmp QS_ROOT=$root UNIT=qs_ddrc UNIT_FILES=$files WORK_HOME=$top
  export NUM_CORES=${NUM_CORES:-4}
  blackboxes=(qs_host_port qs_qos_admit qs_regs qs_read_return qs_ras qs_cmd_queue qs_scheduler
    qs_issue_loop qs_refresh_rh qs_ecc qs_init_power qs_phy_if)
  export UNIT_BLACKBOXES="${blackboxes[*]}"
  glue=$top/results/asap7/qs_ddrc/base/1_2_yosys.v
  rm -f "$glue"
  # the glue is flattened, because yosys keeps no hierarchy around a black box of unknown size
  /usr/bin/time -f '%e %M' -o top.time make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    SYNTH_HIERARCHICAL=0 "$glue" > flow.log 2>&1 || { tail -n 20 flow.log; echo "SYNTH qs_ddrc failed: top level"; exit 1; }
  rm -rf "$top/linked"
  "$root/syn/link_netlists.py" "$top/linked" "$glue" "${links[@]}" > netlists.txt ||
    { echo "SYNTH qs_ddrc failed: netlists not linked"; exit 1; }
  mapfile -t netlists < netlists.txt

  libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" print-WC_LIB_FILES |
    sed -n 's/^WC_LIB_FILES: //p')
  [[ -n $libs ]] || { echo "SYNTH qs_ddrc failed: no WC libraries"; exit 1; }
  rm -f synth_timing.rpt
  DESIGN_NAME=qs_ddrc QS_LIBS=$libs QS_NETLISTS="${netlists[*]}" QS_SDC=$root/syn/constraint.sdc \
    QS_REPORT_DIR=$top /usr/bin/time -f '%e %M' -o sta.time sta -no_init -no_splash -exit \
    "$root/syn/ddrc_timing.tcl" > sta.log 2>&1 || { tail -n 20 sta.log; echo "SYNTH qs_ddrc failed: timing"; exit 1; }
  read -r seconds peak_kb < top.time
  echo "TOP synthesis seconds ${seconds%.*} peak_mb $((peak_kb / 1024))" | tee -a "$summary"
  read -r seconds peak_kb < sta.time
  echo "TOP timing seconds ${seconds%.*} peak_mb $((peak_kb / 1024))" | tee -a "$summary"
  line=$(grep '^SYNTH ' synth_timing.rpt || true)
  if ! [[ $line =~ ^SYNTH\ qs_ddrc\ cells\ [0-9]+\ wns_ps\ -?[0-9.]+\ tns_ps\ -?[0-9.]+$ ]]; then
    echo "SYNTH qs_ddrc failed: malformed summary '$line'"
    exit 1
  fi
  echo "TOTAL seconds $SECONDS" | tee -a "$summary"
  grep '^DATA ' synth_timing.rpt || { echo "SYNTH qs_ddrc failed: no timing without the reset tree"; exit 1; }
  grep '^RESET ' synth_timing.rpt || { echo "SYNTH qs_ddrc failed: no timing of the reset tree"; exit 1; }
  echo "$line"
  exit 0
fi
if [[ $stage == hash ]]; then
  source_hash "$unit" "$params"
  exit 0
fi

mkdir -p "$build/$folder"
cd "$build/$folder"
rm -f sources.sha256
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
    if [[ -n ${QS_LOOP_NETS:-} ]]; then
      grep '^LOOP ' synth_timing.rpt || { echo "SYNTH $unit failed: no issue loop path"; exit 1; }
    fi
    source_hash "$unit" "$params" > sources.sha256
    echo "$line"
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

    # clock tree and global route repair may insert hold buffers up to this share of instances
    export QS_MAX_BUFFER_PERCENT=${QS_MAX_BUFFER_PERCENT:-60}
    # and legalization after it may move a cell this far, in sites and rows
    export QS_MAX_DISPLACEMENT=${QS_MAX_DISPLACEMENT:-"3000 600"}
    export PRE_CTS_TCL=$root/syn/repair_limits.tcl
    export PRE_GLOBAL_ROUTE_TCL=$root/syn/repair_limits.tcl

    "${flow[@]}" finish 2>&1 | tee -a flow.log
    "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=7_pnr_report 2>&1 |
      tee -a flow.log
    [[ -f pnr_report.rpt ]] || { echo "PNR $unit failed: no layout report"; exit 1; }
    line=$(grep '^PNR ' pnr_report.rpt || true)
    num='-?[0-9.]+'
    if ! [[ $line =~ ^PNR\ $unit\ cells\ [0-9]+\ area_um2\ $num(\ tns_(wc|bc)_ps\ $num){2}(\ wns_(wc|bc)_ps\ $num){2}(\ hold_(wc|bc)_ps\ $num){2}\ drc\ [0-9]+\ routed\ [01]\ (pass|fail)$ ]]; then
      echo "PNR $unit failed: malformed summary '$line'"
      exit 1
    fi
    clock=$(grep '^CLOCK ' pnr_report.rpt || true)
    if ! [[ $clock =~ ^CLOCK\ $unit(\ (bc|wc)_(min|max)_ps\ $num){4}(\ (bc|wc)_skew_ps\ $num){2}\ budget_ps\ $num$ ]]; then
      echo "PNR $unit failed: malformed clock latency line '$clock'"
      exit 1
    fi
    reset=$(grep '^RESET ' pnr_report.rpt || true)
    if ! [[ $reset =~ ^RESET\ $unit\ pins\ [1-9][0-9]*(\ (recovery|removal)_(wc|bc)_ps\ $num){4}$ ]]; then
      echo "PNR $unit failed: malformed reset line '$reset'"
      exit 1
    fi
    echo "$line"
    echo "$reset"
    echo "$clock"
    [[ $line == *' pass' ]]
    ;;
  *)
    echo "unknown stage $stage"
    exit 1
    ;;
esac
