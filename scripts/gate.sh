#!/usr/bin/env bash
# Gate-level replay of the sae_top netlist in Icarus, and its power from the replay activity
#
# usage: scripts/gate.sh test|power NETLIST, or scripts/gate.sh rtl
set -u -o pipefail

mode=${1:-}
netlist=${2:-}
root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/gate
crossings=${GATE_CROSSINGS:-100}
window=${POWER_WINDOW:-200}
seed=${GATE_SEED:-1}
parallel=${GATE_PARALLEL:-2}
flow=${FLOW_HOME:-/opt/orfs/flow}
platform=$flow/platforms/asap7
clock_ps=2500

fail() {
  echo "gate: $*"
  echo "RESULT: FAIL"
  exit 1
}

case $mode in
  test|power|rtl) ;;
  *) fail "usage: scripts/gate.sh test|power NETLIST, or scripts/gate.sh rtl" ;;
esac
if [ "$mode" != rtl ]; then
  [ -n "$netlist" ] && [ -f "$netlist" ] || fail "netlist '$netlist' not found, run make synth first"
  netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")
fi
for tool in verilator iverilog vvp gcc sta gzip python3 flock yosys; do
  command -v $tool >/dev/null || fail "$tool not found"
done
[[ $parallel =~ ^[1-3]$ ]] || fail "GATE_PARALLEL must be 1, 2 or 3"
[ -d "$platform/verilog/stdcell" ] || fail "ASAP7 platform not found under $flow"
mkdir -p "$build/logs"
cd "$root"

# make gate and make power may run at the same time, so they build one after the other and share the result
exec 9>"$build/build.lock"

# Top-level testbench that writes the vectors
build_testbench() {
  local key
  key=$(cat rtl/sae.f dv/tb/tb.f dv/tb/c_files.txt lint/verilator.vlt $(grep -v '^#' dv/tb/c_files.txt) \
        $(find rtl dv/tb -type f | sort) | sha1sum)
  if [ -x "$build/tb_top/Vtb_top" ] && [ "$(cat "$build/tb_top.key" 2>/dev/null)" = "$key" ]; then
    return
  fi
  echo "gate: building tb_top (64 channels, latent 16)"
  rm -f "$build/tb_top.key"
  # Built at -O0, because gcc at -O2 spent over 40 minutes on the largest generated file (20 MB) on a
  # loaded machine, while the five recordings take about 20 s each at -O0
  verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j 2 \
    lint/verilator.vlt -f rtl/sae.f --top-module tb_top -GCHANNELS=64 -GLATENT=16 -Idv/tb -f dv/tb/tb.f \
    -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $(grep -v '^#' dv/tb/c_files.txt) -Mdir "$build/tb_top" \
    >"$build/logs/tb_top.build.log" 2>&1 ||
    fail "tb_top build failed, see build/gate/logs/tb_top.build.log"
  echo "$key" >"$build/tb_top.key"
}

# VPI tasks and the Icarus configuration
build_icarus_setup() {
  local include
  include=$(dirname "$(readlink -f "$(command -v iverilog)")")/../include/iverilog
  [ -f "$include/vpi_user.h" ] || fail "vpi_user.h not found in $include"
  gcc -std=gnu99 -O2 -Wall -fPIC -shared -I"$include" -o "$build/sae_gate_fork.vpi" dv/gate/sae_gate_fork.c \
    >"$build/logs/vpi.build.log" 2>&1 || fail "VPI build failed, see build/gate/logs/vpi.build.log"

  # Icarus merges the clock events of the flop always blocks pairwise in its nodangle step, which
  # takes hours on 120k flops, so we compile with a copy of its configuration without that step.
  local lib
  lib=$(dirname "$(readlink -f "$(command -v iverilog)")")/../lib/ivl
  [ -f "$lib/vvp.conf" ] || fail "Icarus library not found at $lib"
  rm -rf "$build/ivl" && mkdir -p "$build/ivl"
  for f in "$lib"/*; do ln -s "$(readlink -f "$f")" "$build/ivl/"; done
  rm "$build/ivl/vvp.conf"
  grep -v '^functor:nodangle' "$lib/vvp.conf" >"$build/ivl/vvp.conf"
}

# Netlist, cell models, VPI tasks and replay testbench
build_replay() {
  local cells="--fast-flops --table-cells"
  [ "${GATE_STOCK_CELLS:-0}" = 1 ] && cells=""
  local key
  key=$( (sha1sum <"$netlist"; cat dv/gate/tb_gate.sv dv/gate/sim_cells.py dv/gate/sae_gate_fork.c; echo "$cells") |
        sha1sum)
  if [ -f "$build/tb_gate.vvp" ] && [ "$(cat "$build/tb_gate.key" 2>/dev/null)" = "$key" ]; then
    echo "gate: reusing the compiled netlist"
    return
  fi
  rm -f "$build/tb_gate.key"
  echo "gate: compiling $netlist"
  python3 dv/gate/sim_cells.py $cells "$platform/verilog/stdcell" "$build/asap7_cells.v" || fail "cell library"

  build_icarus_setup

  # attribute lines only cost Icarus memory
  sed -E '/^\s*\(\*.*\*\)\s*$/d' "$netlist" >"$build/netlist.v" || fail "cannot copy the netlist"
  iverilog -B "$build/ivl" -g2012 -o "$build/tb_gate.vvp" -s tb_gate dv/gate/tb_gate.sv "$build/netlist.v" \
    "$build/asap7_cells.v" >"$build/logs/tb_gate.build.log" 2>&1 ||
    fail "Icarus compile failed, see build/gate/logs/tb_gate.build.log"
  rm -f "$build/netlist.v"
  echo "$key" >"$build/tb_gate.key"
}

# The RTL, elaborated by Yosys into plain Verilog for Icarus, replayed by the same testbench. Its
# registers without reset start from X, as in silicon they start from an unknown value.
build_rtl_replay() {
  local key
  key=$( (cat rtl/sae.f $(find rtl -type f | sort) dv/gate/tb_gate.sv dv/gate/sae_gate_fork.c) | sha1sum)
  if [ -f "$build/tb_rtl.vvp" ] && [ -f "$build/sae_gate_fork.vpi" ] &&
     [ "$(cat "$build/tb_rtl.key" 2>/dev/null)" = "$key" ]; then
    echo "gate: reusing the compiled RTL"
    return
  fi
  rm -f "$build/tb_rtl.key"
  echo "gate: compiling the RTL (64 channels, latent 16)"
  [ -f "$build/sae_gate_fork.vpi" ] && [ -f "$build/ivl/vvp.conf" ] || build_icarus_setup
  yosys -q -l "$build/logs/rtl.yosys.log" -p "read_slang -f rtl/sae.f --top sae_top -D SYNTHESIS \
    --ignore-assertions -G CHANNELS=64 -G LATENT=16; proc; bwmuxmap; opt_clean; \
    write_verilog -noattr $build/rtl.v" >/dev/null 2>&1 ||
    fail "Yosys could not write the RTL, see build/gate/logs/rtl.yosys.log"
  iverilog -B "$build/ivl" -g2012 -o "$build/tb_rtl.vvp" -s tb_gate dv/gate/tb_gate.sv "$build/rtl.v" \
    >"$build/logs/tb_rtl.build.log" 2>&1 ||
    fail "Icarus compile of the RTL failed, see build/gate/logs/tb_rtl.build.log"
  rm -f "$build/rtl.v"
  echo "$key" >"$build/tb_rtl.key"
}

# record NAME PLUSARGS...: run tb_top and keep its vectors
record() {
  local name=$1
  shift
  "$build/tb_top/Vtb_top" +verilator+seed+1 +verilator+rand+reset+2 +seed=$seed "$@" \
    +vectors="$build/$name.vec" >"$build/logs/$name.rtl.log" 2>&1
  grep -q "RESULT: PASS" "$build/logs/$name.rtl.log" || fail "$name: RTL run failed, see build/gate/logs/$name.rtl.log"
}

# A replay stops after GATE_MAX_FAILURES failed checks, because a netlist that has gone wrong once
# rarely recovers and the rest of the replay would only cost time
replay() {
  vvp -M "$build" -msae_gate_fork -n "$build/tb_gate.vvp" +max_failures=${GATE_MAX_FAILURES:-200} "$@"
}

replay_rtl() {
  vvp -M "$build" -msae_gate_fork -n "$build/tb_rtl.vvp" +max_failures=${GATE_MAX_FAILURES:-200} "$@"
}

# summary LOG: cycles and time of one replay, from its last line
summary() {
  sed -n 's/^cycles \([0-9]*\), .*failures \([0-9]*\), \([0-9]*\) s$/\1 cycles, \2 failures, \3 s/p' "$1" 2>/dev/null | tail -1
}

flock 9
build_testbench
[ "$mode" != rtl ] && build_replay
[ "$mode" != power ] && build_rtl_replay
flock -u 9

# The RTL replay from X compares every frame with the model. It shows a register that is read before
# it was ever loaded, which the seeded netlist replay below could hide.
if [ "$mode" = rtl ]; then
  record bitexact +test=bitexact +crossings=$crossings
  start=$SECONDS
  replay_rtl +vectors="$build/bitexact.vec" >"$build/logs/bitexact_rtl_x.log" 2>&1
  echo "gate: bitexact on the RTL from X replayed $(summary "$build/logs/bitexact_rtl_x.log") in $((SECONDS - start)) s"
  grep -q "RESULT: PASS" "$build/logs/bitexact_rtl_x.log" ||
    fail "RTL from X differs from the model, see build/gate/logs/bitexact_rtl_x.log"
  echo "RESULT: PASS"
  exit 0
fi

# The netlist from X checks reset alone: after the internal reset releases, every output must be 0
# or 1. The compared netlist run starts every flop from a seeded random value, because the adders of
# the encoder columns fold the first-operation clear into terms such as acc | ~acc, which stay X in
# simulation while the accumulator has not been loaded since power-up.
if [ "$mode" = test ]; then
  record bitexact +test=bitexact +crossings=$crossings
  start=$SECONDS
  replay +vectors="$build/bitexact.vec" +cycles=${GATE_X_CYCLES:-1000} >"$build/logs/bitexact_x.gate.log" 2>&1 &
  x_run=$!
  [ "$parallel" -lt 2 ] && wait $x_run
  replay +vectors="$build/bitexact.vec" +random_init >"$build/logs/bitexact.gate.log" 2>&1
  wait $x_run
  replay_rtl +vectors="$build/bitexact.vec" >"$build/logs/bitexact_rtl_x.log" 2>&1
  echo "gate: bitexact from X replayed $(summary "$build/logs/bitexact_x.gate.log")"
  echo "gate: bitexact from a seeded start replayed $(summary "$build/logs/bitexact.gate.log")"
  echo "gate: bitexact on the RTL from X replayed $(summary "$build/logs/bitexact_rtl_x.log")"
  echo "gate: replays done in $((SECONDS - start)) s"
  status=0
  grep -q "RESULT: PASS" "$build/logs/bitexact_rtl_x.log" ||
    { echo "gate: RTL from X differs from the model, see build/gate/logs/bitexact_rtl_x.log"; status=1; }
  grep -q "RESULT: PASS" "$build/logs/bitexact_x.gate.log" ||
    { echo "gate: an output is unknown or wrong after reset, see build/gate/logs/bitexact_x.gate.log"; status=1; }
  grep -q "RESULT: PASS" "$build/logs/bitexact.gate.log" ||
    { echo "gate: netlist differs from the model, see build/gate/logs/bitexact.gate.log"; status=1; }
  [ $status -eq 0 ] || fail "gate-level replay failed"
  echo "RESULT: PASS"
  exit 0
fi

# Three windows on the same seed: encoder at full and 5% occupancy, zero suppression at full
names=(encoder_full encoder_5pct threshold_full)
modes=(0 0 1)
occupancies=(100 5 100)
libs=""
for lib in AO_RVT_TT_nldm_211120.lib.gz INVBUF_RVT_TT_nldm_220122.lib.gz OA_RVT_TT_nldm_211120.lib.gz \
           SEQ_RVT_TT_nldm_220123.lib SIMPLE_RVT_TT_nldm_211120.lib.gz; do
  [ -f "$platform/lib/NLDM/asap7sc7p5t_$lib" ] || fail "Liberty file asap7sc7p5t_$lib not found"
  libs="$libs $platform/lib/NLDM/asap7sc7p5t_$lib"
done
mkdir -p "$root/build/power"
rm -f "$root"/build/power/*.rpt "$root"/build/power/*.occupancy "$root/build/power/breakdown.rst"

# occupancy NAME: the testbench's count of nonzero activations over the window
occupancy() {
  grep '^occupancy: ' "$build/logs/$1.rtl.log" >"$root/build/power/$1.occupancy" ||
    fail "$1: no occupancy line in build/gate/logs/$1.rtl.log"
}

for i in 0 1 2; do
  record "${names[$i]}" +test=power +pattern=exact +power_mode=${modes[$i]} +occupancy=${occupancies[$i]} \
    +window=$window
  occupancy "${names[$i]}"
done

# The mixed pattern of the earlier windows is recorded for its occupancy only, not replayed
mixed_names=(mixed_full mixed_5pct)
mixed_occupancies=(100 5)
for i in 0 1; do
  record "${mixed_names[$i]}" +test=power +pattern=mixed +power_mode=0 +occupancy=${mixed_occupancies[$i]} \
    +window=$window
  occupancy "${mixed_names[$i]}"
done

# The three runs share the bring-up. We replay it once, and the replay forks into one branch per window
# at the first cycle where the vectors differ.
split=$(for i in 1 2; do
          cmp "$build/${names[0]}.vec" "$build/${names[$i]}.vec" | sed -n 's/.* line \([0-9]*\)$/\1/p'
        done | sort -n | head -1)
[ -n "$split" ] || fail "the power vectors do not differ"
split=$((split - 2))
for name in "${names[@]}"; do
  first=$(awk 'NR > 1 && $2 != 0 { print NR - 2; exit }' "$build/$name.vec")
  [ -n "$first" ] && [ "$first" -gt "$split" ] || fail "$name: the window starts before the vectors differ"
done
echo "gate: the power runs share $split cycles of bring-up"

# Each branch streams its VCD through a pipe into gzip, because a plain VCD of a window is many GB
args=()
sinks=()
for i in 0 1 2; do
  name=${names[$i]}
  rm -f "$build/$name.vcd" "$build/$name.vcd.gz"
  mkfifo "$build/$name.vcd" || fail "cannot make the pipe $build/$name.vcd"
  gzip -1 <"$build/$name.vcd" >"$build/$name.vcd.gz" &
  sinks+=($!)
  suffix=$([ $i -gt 0 ] && echo $i)
  args+=(+vectors$suffix="$build/$name.vec" +vcd$suffix="$build/$name.vcd")
  [ $i -gt 0 ] && args+=(+log$i="$build/logs/$name.gate.log")
done

measure() {
  local name=$1
  SAE_LIBS="$libs" SAE_NETLIST="$netlist" SAE_VCD="$build/$name.vcd.gz" SAE_SCOPE=tb_gate/u_dut \
    SAE_CLOCK_PS=$clock_ps sta -no_splash -exit dv/gate/power.tcl >"$root/build/power/$name.rpt" 2>&1 ||
    { echo "gate: $name OpenSTA failed, see build/power/$name.rpt"; return 1; }
  rm -f "$build/$name.vcd.gz"
}

start=$SECONDS
replay "${args[@]}" +split=$split +parallel=$parallel +random_init >"$build/logs/${names[0]}.gate.log" 2>&1 &
replayer=$!

# A window is ready once its gzip has ended. OpenSTA measures it when the replays still running leave
# one of the GATE_PARALLEL slots free, and only when its replay matched the model, so a failed window
# costs no other figure. The first branch ends last, because it waits for the others.
waiting=(0 1 2)
measuring=()
released=0
while [ ${#waiting[@]} -gt 0 ] || [ ${#measuring[@]} -gt 0 ]; do
  # a branch that stopped before its window never opened its pipe, which leaves gzip waiting
  if [ $released = 0 ] && ! kill -0 $replayer 2>/dev/null; then
    wait $replayer
    for name in "${names[@]}"; do
      exec {pipe}<>"$build/$name.vcd"
      exec {pipe}>&-
    done
    released=1
    echo "gate: replays done in $((SECONDS - start)) s"
  fi

  still=()
  for job in "${measuring[@]}"; do
    if kill -0 $job 2>/dev/null; then still+=($job); else wait $job || true; fi
  done
  measuring=(${still[@]+"${still[@]}"})

  replaying=0
  for i in "${waiting[@]}"; do
    kill -0 ${sinks[$i]} 2>/dev/null && replaying=$((replaying + 1))
  done
  [ $replaying -gt $parallel ] && replaying=$parallel

  left=()
  for i in "${waiting[@]}"; do
    name=${names[$i]}
    if kill -0 ${sinks[$i]} 2>/dev/null; then
      left+=($i)
    elif ! grep -qs "RESULT: PASS" "$build/logs/$name.gate.log"; then
      wait ${sinks[$i]} || true
      rm -f "$build/$name.vcd"
      echo "gate: $name replayed $(summary "$build/logs/$name.gate.log")"
      echo "gate: $name replay failed, see build/gate/logs/$name.gate.log"
    elif [ $((replaying + ${#measuring[@]})) -lt $parallel ]; then
      wait ${sinks[$i]} || true
      rm -f "$build/$name.vcd"
      echo "gate: $name replayed $(summary "$build/logs/$name.gate.log"), OpenSTA starts at $((SECONDS - start)) s"
      measure "$name" &
      measuring+=($!)
    else
      left+=($i)
    fi
  done
  waiting=(${left[@]+"${left[@]}"})
  sleep 5
done
echo "gate: replays and OpenSTA done in $((SECONDS - start)) s"

python3 scripts/power_report.py build/power --liberty $libs
