#!/usr/bin/env bash
# usage: gate_sim.sh BUILD
set -euo pipefail

build=$(realpath -m "$1")
root=$(cd "$(dirname "$0")/.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells/empty.v" "$root/dv/gate/fakeregfile_64x64.v")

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

mkdir -p "$build/gate"
cd "$root"
status=0

# the encoder netlist against the galois codewords
iverilog -g2012 -o "$build/gate/enc.vvp" -s tb_gate_enc "${models[@]}" "$(netlist qs_ecc_enc)" \
  dv/gate/tb_gate_enc.sv > "$build/gate/enc_build.log" 2>&1 ||
  { tail -n 20 "$build/gate/enc_build.log"; exit 1; }
vvp -n "$build/gate/enc.vvp" +vectors=dv/tests/cases/ecc_codewords.txt | tee "$build/gate/enc.log"
grep -q '^PASS gate enc' "$build/gate/enc.log" || status=1

# init and power from unknown state through reset
iverilog -g2012 -o "$build/gate/init_power.vvp" -s tb_gate_init_power rtl/pkg/qs_pkg.sv \
  "${models[@]}" "$(netlist qs_init_power)" dv/gate/tb_gate_init_power.sv \
  > "$build/gate/init_power_build.log" 2>&1 ||
  { tail -n 20 "$build/gate/init_power_build.log"; exit 1; }
vvp -n "$build/gate/init_power.vvp" | tee "$build/gate/init_power.log"
grep -q '^PASS gate init_power' "$build/gate/init_power.log" || status=1

# the whole controller from unknown state through reset
if [[ ! -f $(netlist qs_ddrc) ]]; then
  echo "FAIL gate reset: no qs_ddrc netlist, run make synth UNIT=qs_ddrc BUILD=$1 first"
  exit 1
fi
iverilog -g2012 -o "$build/gate/reset.vvp" -s tb_gate_reset rtl/pkg/qs_pkg.sv "${models[@]}" \
  "$(netlist qs_ddrc)" dv/gate/tb_gate_reset.sv > "$build/gate/reset_build.log" 2>&1 ||
  { tail -n 20 "$build/gate/reset_build.log"; exit 1; }
vvp -n "$build/gate/reset.vvp" | tee "$build/gate/reset.log"
grep -q '^PASS gate reset' "$build/gate/reset.log" || status=1

exit $status
