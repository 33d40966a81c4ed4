#!/usr/bin/env bash
# usage: dv/gate/unit.sh, after make synth BLOCK=il_eg_find and BLOCK=il_jet_find
set -euo pipefail
export TMPDIR=/tmp

flow_home=${FLOW_HOME:-/opt/orfs/flow}
out=build/gate_unit
syn_out=build/syn
crossings=100
sim_timeout=900
units=(il_eg_find il_jet_find)

fail() {
  echo "gate unit: error: $*" >&2
  exit 1
}

for tool in yosys iverilog vvp sha256sum timeout; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
nldm=$flow_home/platforms/asap7/lib/NLDM
[ -d "$nldm" ] || fail "asap7 liberty folder $nldm not found (FLOW_HOME=$flow_home)"

# the block netlists must be current
netlists=()
for unit in "${units[@]}"; do
  folder=$syn_out/$unit
  [ -s "$folder/netlist.v" ] || fail "$folder/netlist.v not found, run make synth BLOCK=$unit"
  sha256sum --quiet --status -c "$folder/sources.sha256" 2>/dev/null ||
    fail "the sources of $folder/netlist.v changed, run make synth BLOCK=$unit again"
  netlists+=("$folder/netlist.v")
done

std_libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  lib=$syn_out/lib/asap7sc7p5t_$name.lib
  [ -s "$lib" ] || fail "$lib not found, it is unpacked by make synth"
  std_libs+=("$lib")
done
std_libs+=("$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")

rm -rf "$out"
mkdir -p "$out"

read_libs=""
for lib in "${std_libs[@]}"; do
  read_libs+="read_liberty -ignore_miss_func $lib; "
done
yosys -q -l "$out/cells.log" -p "$read_libs write_verilog -noattr $out/cells.v" >/dev/null 2>&1 ||
  fail "cell models not written, see $out/cells.log"

iverilog -g2012 -o "$out/unit.vvp" -s tb_gate_unit rtl/il_pkg.sv dv/gate/tb_gate_unit.sv \
  "${netlists[@]}" "$out/cells.v" syn/sim_models.v >"$out/build.log" 2>&1 ||
  fail "build failed, see $out/build.log"

# two seeds, each with the 8-cycle reset and with a single reset cycle
status=0
printf '%-12s  %7s  %12s  %9s  %9s  %9s  %6s\n' run checked region_beats jet_beats control_x data_x result \
  >"$out/results.txt"
for seed in 1 2; do
  for reset in 8 1; do
    name=seed${seed}_reset$reset
    log=$out/$name.log
    timeout "$sim_timeout" vvp -n "$out/unit.vvp" +seed="$seed" +reset="$reset" \
      +crossings="$crossings" >"$log" 2>&1 || status=1
    beats=$(sed -n 's/^gate unit: \([0-9]*\) cycles checked, \([0-9]*\) region beats, \([0-9]*\) jet beats.*/\1 \2 \3/p' "$log")
    unknown=$(sed -n 's/^gate unit: control outputs unknown in \([0-9]*\) cycles, data unknown under valid in \([0-9]*\)$/\1 \2/p' "$log")
    if [ -z "$beats" ] || [ -z "$unknown" ]; then
      echo "gate unit: error: $log lacks a summary line" >&2
      status=1
      continue
    fi
    result=fail
    if grep -q '^TEST PASSED' "$log" && ! grep -q 'TEST FAILED' "$log"; then
      result=pass
    else
      status=1
    fi
    read -r checked region jet <<<"$beats"
    read -r control_x data_x <<<"$unknown"
    printf '%-12s  %7s  %12s  %9s  %9s  %9s  %6s\n' "$name" "$checked" "$region" "$jet" \
      "$control_x" "$data_x" "$result" >>"$out/results.txt"
  done
done
cat "$out/results.txt"
[ "$status" = 0 ] || fail "a run failed, see the logs in $out"
echo "gate unit: pass"
