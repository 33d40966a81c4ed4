#!/usr/bin/env bash
# usage: scripts/elab.sh [full|formal ...]
set -euo pipefail
export TMPDIR=/tmp

out=build/elab
mkdir -p "$out"
if [ $# -gt 0 ]; then
  builds=("$@")
else
  builds=(full formal)
fi

flow_home=${FLOW_HOME:-/opt/orfs/flow}
liberty=$flow_home/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
gate_cell=ICGx1_ASAP7_75t_R
latches='t:$*latch* t:$_DLATCH* %u'

# port-only view of the gate cell for the slang driver check, yosys reads the liberty itself
cat >"$out/cells.sv" <<EOF_CELLS
module $gate_cell (
    input  CLK,
    input  ENA,
    input  SE,
    output GCLK
);
endmodule
EOF_CELLS

failed=0
summary=()
for build in "${builds[@]}"; do
  if ! python3 scripts/filelist.py rtl/build_"$build".f; then
    summary+=("$build: file list incomplete, not elaborated")
    failed=1
    continue
  fi

  # the full build is the synthesis view with the gate cell from the liberty,
  # the formal build is the latch model that simulation and proofs read
  if [ "$build" = full ]; then
    if [ ! -f "$liberty" ]; then
      echo "error: $liberty not found (FLOW_HOME=$flow_home)"
      summary+=("$build: liberty missing, not elaborated")
      failed=1
      continue
    fi
    read_cells="read_liberty -lib $liberty"
    read_options=""
    driver_options=(-DSYNTHESIS "$out/cells.sv" --suppress-warnings "$out/cells.sv")
  else
    read_cells=""
    read_options="--no-synthesis-define"
    driver_options=()
  fi

  # read_slang turns a variable that is never assigned into X, so slang reports those
  drivers_log=$out/${build}_drivers.log
  if slang -Wnone -Wunassigned-variable -Wundriven-net -f rtl/build_"$build".f \
    "${driver_options[@]}" >"$drivers_log" 2>&1 &&
    grep -q '^Build succeeded: 0 errors, 0 warnings' "$drivers_log"; then
    drivers=clean
  else
    head -n 40 "$drivers_log"
    echo "(full log in $drivers_log)"
    drivers=failed
    failed=1
  fi

  log=$out/$build.log
  cat >"$out/$build.ys" <<EOF_YOSYS
$read_cells
read_slang $read_options -f rtl/build_$build.f
hierarchy -check -top il_l1calo
proc
check -assert
tee -q -o $out/${build}_stat.txt stat
tee -q -o $out/${build}_gate_latches.txt select -list $latches a:src=*il_clock_gate.sv:* %i
select -assert-none $latches a:src=*il_clock_gate.sv:* %d
EOF_YOSYS
  if yosys -q -l "$log" -s "$out/$build.ys" >/dev/null 2>&1; then
    stat=$out/${build}_stat.txt
    cells=$(awk '$2 == "cells" {print $1; exit}' "$stat")
    memory_bits=$(awk '$2 == "memory" && $3 == "bits" {print $1; exit}' "$stat")
    flops=$(awk '$2 ~ /^\$(a|s|al)?dff(e|sr|sre|ce)?$/ {n += $1} END {print n + 0}' "$stat")
    gate_cells=$(awk -v cell="$gate_cell" '$2 == cell {n += $1} END {print n + 0}' "$stat")
    gate_latches=$(grep -c . "$out/${build}_gate_latches.txt" || true)
    summary+=("$build: ${cells:-0} cells, $flops flip-flop cells, ${memory_bits:-0} memory bits, $gate_cells gate cells, $gate_latches gate latches, undriven check $drivers, yosys check clean")
  else
    grep -E 'ERROR|Warning|problem|error:' "$log" | head -n 40 || true
    echo "(full log in $log)"
    summary+=("$build: yosys failed, undriven check $drivers, see $log")
    failed=1
  fi
done

for line in "${summary[@]}"; do
  echo "elab $line"
done
exit $failed
