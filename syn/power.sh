#!/usr/bin/env bash
# usage: syn/power.sh, or make power
set -euo pipefail
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb | "") export TERM=xterm ;;
esac

target=power
out=build/power
syn_out=build/syn
cases=(power_low power_full)
source syn/netlist.sh

for tool in yosys verilator iverilog vvp sta python3 sha256sum timeout; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
take_netlist
read_std_libs

# the Liberty file of every macro kind that the netlist instantiates
macro_libs=()
for macro in $(grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' "$syn_out/netlist.v" | sort -u); do
  [ -s "$nldm/$macro.lib" ] || fail "macro $macro of the netlist has no Liberty file in $nldm"
  macro_libs+=("$nldm/$macro.lib")
done

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)

write_cell_models

# RTL run of each case, which records the ports every cycle
echo "power: building the RTL testbench with the port recorder"
timeout 1800 verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -Wno-fatal -f dv/power/record.f --top-module tb_l1calo \
  --build-jobs 2 -Mdir "$out/record" >"$out/record.log" 2>&1 ||
  fail "RTL testbench build failed or timed out, see $out/record.log"
for name in "${cases[@]}"; do
  mkdir -p "$out/$name"
  PYTHONPATH=dv/model python3 -m ilmodel.gen --test "$name" --out "$out/$name/case" \
    >"$out/$name/gen.log" 2>&1 || fail "generator failed, see $out/$name/gen.log"
  timeout 7200 "$out/record/Vtb_l1calo" +verilator+rand+reset+2 +verilator+seed+1 \
    +test="$name" +casedir="$(pwd)/$out/$name/case" +vectors="$out/$name/vectors.txt" \
    >"$out/$name/rtl.log" 2>&1 || fail "RTL run of $name failed or timed out, see $out/$name/rtl.log"
  if ! grep -q '^TEST PASSED' "$out/$name/rtl.log" || grep -q 'TEST FAILED' "$out/$name/rtl.log"; then
    fail "RTL run of $name differs from the model, see $out/$name/rtl.log"
  fi
done

# the netlist replays the recorded inputs and checks its outputs in the window
echo "power: building the netlist replay"
timeout 1800 iverilog -g2012 -o "$out/replay.vvp" -s tb_power_replay rtl/il_pkg.sv \
  dv/power/tb_power_replay.sv "$syn_out/netlist.v" "$out/cells.v" syn/sim_models.v \
  >"$out/replay_build.log" 2>&1 || fail "netlist replay build failed, see $out/replay_build.log"
echo "power: replaying ${cases[*]} on the netlist, 10 crossings before a window of 200"
pids=()
for name in "${cases[@]}"; do
  timeout 7200 vvp -n "$out/replay.vvp" +vectors="$out/$name/vectors.txt" \
    +trace="$out/$name/activity.vcd" +warmup=10 +crossings=200 \
    >"$out/$name/replay.log" 2>&1 &
  pids+=($!)
done
for index in "${!cases[@]}"; do
  name=${cases[$index]}
  wait "${pids[$index]}" || fail "netlist replay of $name failed or timed out, see $out/$name/replay.log"
  if ! grep -q '^TEST PASSED' "$out/$name/replay.log" || grep -q 'TEST FAILED' "$out/$name/replay.log"; then
    fail "netlist replay of $name failed, see $out/$name/replay.log"
  fi
done

# power at the slow corner from the activity of the window
for name in "${cases[@]}"; do
  POWER_NETLIST=$syn_out/netlist.v POWER_CASE=$out/$name POWER_LIBS="${std_libs[*]} ${macro_libs[*]}" \
    timeout 3600 sta -no_init -no_splash -exit syn/power.tcl >"$out/$name/sta.log" 2>&1 ||
    fail "sta failed or timed out on $name, see $out/$name/sta.log"
done

status=0
python3 syn/report.py power "$out" || status=$?
[ -s "$out/results.txt" ] && echo "run time: $(($(date +%s) - start)) s" | tee -a "$out/results.txt"
exit "$status"
