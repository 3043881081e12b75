#!/usr/bin/env bash
# usage: gate_sim.sh BUILD
set -euo pipefail

build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"

# the cells of every netlist become UDPs and small modules written from the functions of
# the flow's WC libraries, because Icarus spends most of its memory on cell instances, and
# GATE_CELLS=modules uses the cell modules generated from the same functions instead
libs=$(cd "$root" && QS_ROOT=$root UNIT=qs_ecc_enc UNIT_FILES= WORK_HOME=$build/gate/flow MAKEFLAGS= \
  make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" print-WC_LIB_FILES |
  sed -n 's/^WC_LIB_FILES: //p' | tr ' ' '\n' | grep -v fakeregfile || true)
[[ -n $libs ]] || { echo "FAIL gate: no WC libraries from the flow"; exit 1; }
mapfile -t libs <<< "$libs"
flatten() {
  local output=$1
  shift
  if [[ ${GATE_CELLS:-inline} == modules ]]; then
    cat "$root/dv/gate/asap7_cells.v" "$@" > "$output"
  else
    "$root/scripts/gen_cell_models.py" --instances --flatten "$@" -- "$output" "${libs[@]}"
  fi
}

# iverilog runs from a copy of its base folder whose vvp.conf drops the nodangle functor, because
# nodangle compares the event of every flop with all others on the same clock net and took hours
mkdir -p "$build/gate"
echo 'module empty; endmodule' > "$build/gate/empty.v"
IVERILOG_ICONFIG=$build/gate/iconfig.txt iverilog -o /dev/null "$build/gate/empty.v" 2> /dev/null ||
  { echo "FAIL gate: iverilog does not run"; exit 1; }
ivl_home=$(sed -n 's/^basedir://p' "$build/gate/iconfig.txt")
[[ -f $ivl_home/vvp.conf ]] || { echo "FAIL gate: no vvp.conf in the Icarus base folder '$ivl_home'"; exit 1; }
ivl_base=$build/gate/ivl
rm -rf "$ivl_base"
mkdir -p "$ivl_base"
ln -s "$ivl_home"/* "$ivl_base"/
rm "$ivl_base/vvp.conf"
grep -v '^functor:nodangle$' "$ivl_home/vvp.conf" > "$ivl_base/vvp.conf"
iverilog_cmd=(iverilog -B "$ivl_base" -g2012)
compile() {
  "${iverilog_cmd[@]}" "$@"
}

netlist() {
  echo "$build/syn/$1/results/asap7/$1/base/1_2_yosys.v"
}

# unit netlists are synthesized here when missing, and the whole controller takes
# hours, so its netlist must come from an earlier make synth UNIT=qs_ddrc
for unit in qs_ecc_enc qs_init_power; do
  if [[ ! -f $(netlist "$unit") ]]; then
    "$root/syn/run_flow.sh" synth "$build/syn" "$unit"
  fi
done

cd "$root"
status=0
flatten "$build/gate/enc_netlist.v" "$(netlist qs_ecc_enc)" || { echo "FAIL gate enc: netlist not flattened"; exit 1; }
flatten "$build/gate/init_power_netlist.v" "$(netlist qs_init_power)" ||
  { echo "FAIL gate init_power: netlist not flattened"; exit 1; }

# the encoder netlist against the galois codewords
compile -o "$build/gate/enc.vvp" -s tb_gate_enc "$build/gate/enc_netlist.v" dv/gate/tb_gate_enc.sv \
  > "$build/gate/enc_build.log" 2>&1 ||
  { tail -n 20 "$build/gate/enc_build.log"; exit 1; }
vvp -n "$build/gate/enc.vvp" +vectors=dv/tests/cases/ecc_codewords.txt | tee "$build/gate/enc.log"
grep -q '^PASS gate enc' "$build/gate/enc.log" || status=1

# init and power from unknown state through reset
compile -o "$build/gate/init_power.vvp" -s tb_gate_init_power rtl/pkg/qs_pkg.sv \
  "$build/gate/init_power_netlist.v" dv/gate/tb_gate_init_power.sv > "$build/gate/init_power_build.log" 2>&1 ||
  { tail -n 20 "$build/gate/init_power_build.log"; exit 1; }
vvp -n "$build/gate/init_power.vvp" | tee "$build/gate/init_power.log"
grep -q '^PASS gate init_power' "$build/gate/init_power.log" || status=1

# the whole controller, linked from its unit netlists by make synth UNIT=qs_ddrc
linked=$build/syn/qs_ddrc/netlists.txt
if [[ ! -f $linked || ! -f $build/syn/qs_ddrc/synth_timing.rpt ]]; then
  echo "FAIL gate reset: no qs_ddrc netlist, run make synth UNIT=qs_ddrc BUILD=$1 first"
  echo "FAIL gate smoke: no qs_ddrc netlist"
  exit 1
fi
mapfile -t ddrc < "$linked"
# the flattened controller is kept while it is newer than the netlists and the generator
ddrc_netlist=$build/gate/ddrc_netlist_${GATE_CELLS:-inline}.v
stale=0
for file in "$linked" "${ddrc[@]}" "$root/scripts/gen_cell_models.py"; do
  [[ -f $ddrc_netlist && $ddrc_netlist -nt $file ]] || stale=1
done
if ((stale)); then
  rm -f "$ddrc_netlist"
  flatten "$ddrc_netlist.part" "${ddrc[@]}" || { echo "FAIL gate reset: netlist not flattened"; exit 1; }
  mv "$ddrc_netlist.part" "$ddrc_netlist"
fi

# the simulations may take up to this much memory, so one that outgrows it fails
limit_gb=${GATE_MEM_GB:-10}
limit_kb=$((limit_gb * 1024 * 1024))

# on a shared machine GATE_RESERVE_GB more is left free for other jobs
wait_for_memory() {
  local need=$((limit_gb + ${GATE_RESERVE_GB:-0}))
  while (($(awk '/MemAvailable/ { print int($2 / 1048576) }' /proc/meminfo) < need)); do
    sleep 30
  done
}

# GATE_BENCHES picks the controller checks, so that each can be given a lock of its own
for bench in ${GATE_BENCHES:-reset smoke}; do
  wait_for_memory
  if ! (ulimit -v $limit_kb; /usr/bin/time -f '%e %M' -o "$build/gate/${bench}_build.time" \
    "${iverilog_cmd[@]}" -I dv/gate -o "$build/gate/$bench.vvp" -s "tb_gate_$bench" rtl/pkg/qs_pkg.sv \
    "$ddrc_netlist" dv/gate/fakeregfile_64x64.v "dv/gate/tb_gate_$bench.sv") > "$build/gate/${bench}_build.log" 2>&1; then
    tail -n 20 "$build/gate/${bench}_build.log"
    echo "FAIL gate $bench: netlist did not compile"
    status=1
    continue
  fi
  wait_for_memory
  (ulimit -v $limit_kb; /usr/bin/time -f '%e %M' -o "$build/gate/$bench.time" \
    timeout "${GATE_TIMEOUT:-5400}" vvp -n "$build/gate/$bench.vvp") > "$build/gate/$bench.log" 2>&1 || true
  tail -n 5 "$build/gate/$bench.log"
  read -r build_seconds build_kb < <(tail -n 1 "$build/gate/${bench}_build.time")
  read -r run_seconds run_kb < <(tail -n 1 "$build/gate/$bench.time")
  echo "gate $bench: compile ${build_seconds%.*} s peak_mb $((build_kb / 1024)), run ${run_seconds%.*} s peak_mb $((run_kb / 1024))"
  if ! grep -q "^PASS gate $bench" "$build/gate/$bench.log"; then
    grep -q "^FAIL gate $bench" "$build/gate/$bench.log" ||
      echo "FAIL gate $bench: no result, the simulation ended or was stopped without one"
    status=1
  fi
done

exit $status
