#!/usr/bin/env bash
# Gate-level replay of the sae_top netlist in Icarus, and its power from the replay activity
#
# usage: scripts/gate.sh test|power NETLIST
set -u -o pipefail

mode=${1:-}
netlist=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/gate
crossings=${GATE_CROSSINGS:-100}
window=${POWER_WINDOW:-200}
seed=${GATE_SEED:-1}
flow=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow/platforms/asap7
clock_ps=2500

fail() {
  echo "gate: $*"
  echo "RESULT: FAIL"
  exit 1
}

case $mode in
  test|power) ;;
  *) fail "usage: scripts/gate.sh test|power NETLIST" ;;
esac
[ -n "$netlist" ] && [ -f "$netlist" ] || fail "netlist '$netlist' not found, run make synth first"
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
for tool in verilator iverilog vvp sta python3; do
  command -v $tool >/dev/null || fail "$tool not found"
done
[ -d "$platform/verilog/stdcell" ] || fail "ASAP7 platform not found under $flow"
mkdir -p "$build/logs"
cd "$root"

# Top-level testbench that writes the vectors
build_testbench() {
  echo "gate: building tb_top (64 channels, latent 16)"
  verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j 2 \
    lint/verilator.vlt -f rtl/sae.f --top-module tb_top -GCHANNELS=64 -GLATENT=16 -Idv/tb -f dv/tb/tb.f \
    -CFLAGS -O2 $(grep -v '^#' dv/tb/c_files.txt) -Mdir "$build/tb_top" >"$build/logs/tb_top.build.log" 2>&1 ||
    fail "tb_top build failed, see build/gate/logs/tb_top.build.log"
}

# Netlist, cell models and replay testbench
build_replay() {
  echo "gate: compiling $netlist"
  local fast=--fast-flops
  [ "${GATE_UDP_FLOPS:-0}" = 1 ] && fast=""
  python3 dv/gate/sim_cells.py $fast "$platform/verilog/stdcell" "$build/asap7_cells.v" || fail "cell library"
  # Icarus merges the clock events of the flop always blocks pairwise in its nodangle step, which
  # takes hours on 120k flops, so we compile with a copy of its configuration without that step.
  local lib
  lib=$(dirname "$(readlink -f "$(command -v iverilog)")")/../lib/ivl
  [ -f "$lib/vvp.conf" ] || fail "Icarus library not found at $lib"
  rm -rf "$build/ivl" && mkdir -p "$build/ivl"
  for f in "$lib"/*; do ln -s "$(readlink -f "$f")" "$build/ivl/"; done
  rm "$build/ivl/vvp.conf"
  grep -v '^functor:nodangle' "$lib/vvp.conf" >"$build/ivl/vvp.conf"

  # attribute lines only cost Icarus memory
  sed -E '/^\s*\(\*.*\*\)\s*$/d' "$netlist" >"$build/netlist.v" || fail "cannot copy the netlist"
  iverilog -B "$build/ivl" -g2012 -o "$build/tb_gate.vvp" -s tb_gate dv/gate/tb_gate.sv "$build/netlist.v" "$build/asap7_cells.v" \
    >"$build/logs/tb_gate.build.log" 2>&1 || fail "Icarus compile failed, see build/gate/logs/tb_gate.build.log"
}

# record NAME PLUSARGS...: run tb_top and keep its vectors
record() {
  local name=$1
  shift
  "$build/tb_top/Vtb_top" +verilator+seed+1 +verilator+rand+reset+2 +seed=$seed "$@" \
    +vectors="$build/$name.vec" >"$build/logs/$name.rtl.log" 2>&1
  grep -q "RESULT: PASS" "$build/logs/$name.rtl.log" || fail "$name: RTL run failed, see build/gate/logs/$name.rtl.log"
}

# replay NAME PLUSARGS...: run the netlist on the vectors
replay() {
  local name=$1
  shift
  local start=$SECONDS
  vvp -n "$build/tb_gate.vvp" +vectors="$build/$name.vec" "$@" >"$build/logs/$name.gate.log" 2>&1
  local cycles
  cycles=$(sed -n 's/^cycles \([0-9]*\),.*/\1/p' "$build/logs/$name.gate.log")
  echo "gate: $name replayed ${cycles:-no} cycles in $((SECONDS - start)) s"
  grep -q "RESULT: PASS" "$build/logs/$name.gate.log" || return 1
}

build_testbench
build_replay

if [ "$mode" = test ]; then
  record bitexact +test=bitexact +crossings=$crossings
  replay bitexact || fail "netlist differs from the model, see build/gate/logs/bitexact.gate.log"
  echo "RESULT: PASS"
  exit 0
fi

# Three windows on the same seed: encoder at full and 5% occupancy, zero suppression at full
cases="encoder_full:0:100 encoder_5pct:0:5 threshold_full:1:100"
libs=""
for lib in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
           SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz; do
  [ -f "$platform/lib/NLDM/asap7sc7p5t_$lib" ] || fail "Liberty file asap7sc7p5t_$lib not found"
  libs="$libs $platform/lib/NLDM/asap7sc7p5t_$lib"
done
mkdir -p "$root/build/power"

measure() {
  local name=$1 power_mode=$2 occupancy=$3
  record "$name" +test=power +power_mode=$power_mode +occupancy=$occupancy +window=$window || return 1
  replay "$name" +vcd="$build/$name.vcd" || { echo "gate: $name replay failed"; return 1; }
  SAE_LIBS="$libs" SAE_NETLIST="$netlist" SAE_VCD="$build/$name.vcd" SAE_SCOPE=tb_gate/u_dut \
    SAE_CLOCK_PS=$clock_ps sta -no_splash -exit dv/gate/power.tcl >"$root/build/power/$name.rpt" 2>&1 ||
    { echo "gate: $name OpenSTA failed"; return 1; }
  rm -f "$build/$name.vcd"
}

# Icarus is single-threaded, so two windows run at once
pids=""
for spec in $cases; do
  IFS=: read -r name power_mode occupancy <<<"$spec"
  while [ "$(jobs -rp | wc -l)" -ge 2 ]; do sleep 5; done
  measure "$name" "$power_mode" "$occupancy" &
  pids="$pids $!"
done
status=0
for pid in $pids; do wait "$pid" || status=1; done
[ $status -eq 0 ] || fail "a power window failed, see build/gate/logs"

python3 scripts/power_report.py build/power
