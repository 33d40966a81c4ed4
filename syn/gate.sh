#!/usr/bin/env bash
# usage: syn/gate.sh, or make gate
set -euo pipefail
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb | "") export TERM=xterm ;;
esac

target=gate
out=build/gate
syn_out=build/syn
build_timeout=3600
sim_timeout=7200
memory_limit_gb=${GATE_MEMORY_GB:-16}
parallel=${GATE_PARALLEL:-1}
seeds=(1 2)
test_name=smoke
source syn/netlist.sh

for tool in yosys verilator iverilog vvp python3 sha256sum timeout awk ps; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
take_netlist
read_std_libs

rm -rf "$out"
mkdir -p "$out"
start=$(date +%s)

# runs a command under the time-out and stops it when its resident memory passes the limit
limited() {
  local log=$1 seconds=$2
  shift 2
  timeout "$seconds" "$@" >"$log" 2>&1 &
  local pid=$! rss children
  while kill -0 "$pid" 2>/dev/null; do
    children=$(ps -o pid= --ppid "$pid" | tr -s ' \n' ',' | sed 's/^,//; s/,$//') || true
    rss=$(ps -o rss= -p "$pid${children:+,$children}" | awk '{sum += $1} END {print sum + 0}') || true
    rss=${rss:-0}
    if [ "$rss" -gt $((memory_limit_gb * 1024 * 1024)) ]; then
      echo "gate: stopped at $((rss / 1024)) MB resident, above GATE_MEMORY_GB=$memory_limit_gb" >>"$log"
      kill "$pid" 2>/dev/null || true
      wait "$pid" || true
      return 1
    fi
    sleep 5
  done
  wait "$pid"
}

write_cell_models

# every state variable of a cell model takes a random start value in a build with GATE_RANDOM_START
# One initial block per cell model holds all of its state, to keep the number of waiting threads low.
awk '/^  reg (\[[0-9]+:[0-9]+\] )?[A-Za-z_][A-Za-z_0-9]*;$/ {
       name = $NF; sub(/;$/, "", name); names[++count] = name; states++
     }
     /^endmodule$/ && count > 0 {
       print "`ifdef GATE_RANDOM_START"
       print "  initial begin"
       print "    @(`GATE_RANDOM_START.random_start);"
       for (item = 1; item <= count; item++)
         print "    " names[item] " = `GATE_RANDOM_START.start_value();"
       print "  end"
       print "`endif"
       count = 0
     }
     { print }
     END { if (states == 0) exit 1 }' "$out/cells.v" >"$out/cells_start.v" ||
  fail "no state variable found in the cell models $out/cells.v"
mv "$out/cells_start.v" "$out/cells.v"

# RTL run of the test, checked against the model, which records the ports every cycle
echo "gate: building the RTL testbench with the port recorder"
timeout "$build_timeout" verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -Wno-fatal --output-split 4000 --output-split-cfuncs 400 -CFLAGS -O1 \
  -f dv/power/record.f --top-module tb_l1calo --build-jobs 2 -Mdir "$out/record" \
  >"$out/record.log" 2>&1 || fail "RTL testbench build failed or timed out, see $out/record.log"
mkdir -p "$out/rtl"
bash dv/tb/gen.sh "$test_name" "$out/rtl/case" >"$out/rtl/gen.log" 2>&1 ||
  fail "generator failed, see $out/rtl/gen.log"
timeout "$sim_timeout" "$out/record/Vtb_l1calo" +verilator+rand+reset+2 +verilator+seed+1 \
  +test="$test_name" +casedir="$(pwd)/$out/rtl/case" +vectors="$out/rtl/vectors.txt" \
  >"$out/rtl/run.log" 2>&1 || fail "RTL run of $test_name failed or timed out, see $out/rtl/run.log"
if ! grep -q '^TEST PASSED' "$out/rtl/run.log" || grep -q 'TEST FAILED' "$out/rtl/run.log"; then
  fail "RTL run of $test_name differs from the model, see $out/rtl/run.log"
fi

# the same vectors with the first reset cut to its last cycle
mkdir -p "$out/smoke" "$out/reset1"
cp "$out/rtl/vectors.txt" "$out/smoke/vectors.txt"
awk 'state == 0 && $1 == "1" { held = $0; state = 1; next }
     state == 1 && $1 == "1" { held = $0; next }
     state == 1 { print held; state = 2 }
     { print }' "$out/rtl/vectors.txt" >"$out/reset1/vectors.txt"
recorded=$(awk '$1 == "1" { n++ } END { print n + 0 }' "$out/smoke/vectors.txt")
shortened=$(awk '$1 == "1" { n++ } END { print n + 0 }' "$out/reset1/vectors.txt")
[ "$recorded" -ge 1 ] && [ "$shortened" -eq 1 ] ||
  fail "the vectors hold $recorded reset cycles, the shortened ones $shortened instead of 1"

# the netlist replays the inputs from X and from random start values, and checks its outputs
sources=(rtl/il_pkg.sv dv/gate/tb_gate_replay.sv "$syn_out/netlist.v" "$out/cells.v" syn/sim_models.v)
echo "gate: building the netlist replays, $parallel at a time"
builds=()
for image in replay random; do
  defines=()
  [ "$image" = random ] && defines=(-DGATE_RANDOM_START=tb_gate_replay)
  limited "$out/${image}_build.log" "$build_timeout" iverilog -g2012 -o "$out/$image.vvp" \
    "${defines[@]}" -s tb_gate_replay "${sources[@]}" &
  builds+=($!)
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    sleep 5
  done
done
wait "${builds[0]}" || fail "netlist replay build failed or timed out, see $out/replay_build.log"
wait "${builds[1]}" || fail "random-start replay build failed or timed out, see $out/random_build.log"

# run name, vectors, start and simulation
runs=(smoke reset1)
vectors_of=(smoke reset1)
start_of=(X X)
for seed in "${seeds[@]}"; do
  runs+=("random$seed" "random${seed}_reset1")
  vectors_of+=(smoke reset1)
  start_of+=("seed $seed" "seed $seed")
done
echo "gate: replaying $test_name on the netlist with $recorded reset cycles and with 1," \
  "from X and from random values with seeds ${seeds[*]}, $parallel at a time"
status=0
pids=()
wait_runs() {
  local index
  for index in "${!pids[@]}"; do
    wait "${pids[$index]}" || {
      echo "gate: netlist replay ${runs[$index]} failed, ran out of time or memory," \
        "see $out/${runs[$index]}/replay.log" >&2
      status=1
    }
  done
}
for index in "${!runs[@]}"; do
  name=${runs[$index]}
  mkdir -p "$out/$name"
  if [ "${start_of[$index]}" = X ]; then
    image=$out/replay.vvp
    plusargs=()
  else
    image=$out/random.vvp
    plusargs=(+seed="${start_of[$index]#seed }")
  fi
  limited "$out/$name/replay.log" "$sim_timeout" vvp -n "$image" \
    +vectors="$out/${vectors_of[$index]}/vectors.txt" "${plusargs[@]}" &
  pids[index]=$!
  running=$(jobs -rp | wc -l)
  while [ "$running" -ge "$parallel" ]; do
    sleep 5
    running=$(jobs -rp | wc -l)
  done
done
wait_runs
run_time=$(($(date +%s) - start))

# summary
{
  echo "gate-level check of il_l1calo, test $test_name, netlist $syn_out/netlist.v"
  echo "run time: $run_time s"
  echo
  printf '%-15s  %6s  %12s  %8s  %12s  %15s  %9s  %9s  %10s\n' run start reset_cycles vectors \
    compared_out compared_reset control_x data_x mismatches
} >"$out/results.txt"
total=0
for index in "${!runs[@]}"; do
  name=${runs[$index]}
  log=$out/$name/replay.log
  counts=$(sed -n 's/^gate replay: \([0-9]*\) cycles compared after reset, \([0-9]*\) in reset$/\1 \2/p' "$log")
  unknown=$(sed -n 's/^gate replay: control outputs unknown in \([0-9]*\) cycles, data unknown under valid in \([0-9]*\), outputs differ in \([0-9]*\)$/\1 \2 \3/p' "$log")
  vectors=$(sed -n 's/^gate replay: \([0-9]*\) vectors, reset ends at cycle [0-9]*$/\1/p' "$log")
  if [ -z "$counts" ] || [ -z "$unknown" ] || [ -z "$vectors" ]; then
    echo "gate: error: $log lacks a summary line" >&2
    status=1
    continue
  fi
  read -r compared in_reset <<<"$counts"
  read -r control_x data_x mismatches <<<"$unknown"
  resets=$([ "${vectors_of[$index]}" = smoke ] && echo "$recorded" || echo 1)
  start_kind=${start_of[$index]}
  [ "$start_kind" = X ] || start_kind=${start_kind#seed }
  if [ "$start_kind" = X ]; then
    grep -q '^gate replay: started from X$' "$log" || {
      echo "gate: error: $log does not say that it started from X" >&2
      status=1
    }
  else
    grep -q "^gate replay: started from random values, seed $start_kind\$" "$log" || {
      echo "gate: error: $log does not say that it started from random values with seed $start_kind" >&2
      status=1
    }
    start_kind=seed$start_kind
  fi
  printf '%-15s  %6s  %12s  %8s  %12s  %15s  %9s  %9s  %10s\n' "$name" "$start_kind" "$resets" \
    "$vectors" "$compared" "$in_reset" "$control_x" "$data_x" "$mismatches" >>"$out/results.txt"
  if ! grep -q '^TEST PASSED' "$log" || grep -q 'TEST FAILED' "$log"; then
    echo "gate: error: netlist replay $name failed ($control_x cycles with an unknown control" \
      "output, $data_x with unknown data under valid, $mismatches differing from the RTL)," \
      "see $log" >&2
    status=1
  fi
  total=$((total + compared))
done
{
  echo
  if [ "$status" = 0 ]; then echo "result: pass"; else echo "result: fail"; fi
} >>"$out/results.txt"
cat "$out/results.txt"
[ "$status" = 0 ] || exit 1
echo "gate: pass, outputs compared with the RTL in $total cycles after reset"
