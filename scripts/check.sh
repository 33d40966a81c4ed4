#!/usr/bin/env bash
set -euo pipefail
export TMPDIR=/tmp

step=${1:-}
[ "$step" = lint ] || [ "$step" = elab ] || { echo "usage: scripts/check.sh lint|elab"; exit 1; }
out=build/$step
mkdir -p "$out"
failed=0

# slang exits with 0 on warnings, so its closing line is read
slang_clean() {
  slang "$@" >"$log" 2>&1 && grep -q '^Build succeeded: 0 errors, 0 warnings' "$log"
}

show() {
  head -n 40 "$log"
  echo "(full log in $log)"
  failed=1
}

lint() {
  local build=$1 verilator=clean slang=clean
  log=$out/${build}_verilator.log
  verilator --lint-only -Wall lint/verilator.vlt -f rtl/build_"$build".f -f rtl/il_l1calo_chk.f \
    >"$log" 2>&1 || { verilator=failed; show; }
  log=$out/${build}_slang.log
  slang_clean --error-limit 0 -f rtl/build_"$build".f -f rtl/il_l1calo_chk.f || { slang=failed; show; }
  echo "lint $build: verilator $verilator, slang $slang"
}

# the full build is the synthesis view with the clock gate cell from the liberty,
# the formal build is the latch model that simulation and the proofs read
elab() {
  local build=$1 drivers=clean cells=() read="read_slang --no-synthesis-define -f rtl/build_$1.f"
  local gate_cell=ICGx1_ASAP7_75t_R latches='t:$*latch* t:$_DLATCH* %u'
  if [ "$build" = full ]; then
    local liberty=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
    [ -f "$liberty" ] || { echo "error: $liberty not found"; failed=1; return; }
    printf 'module %s (input CLK, input ENA, input SE, output GCLK);\nendmodule\n' $gate_cell >"$out/cells.sv"
    cells=(-DSYNTHESIS "$out/cells.sv" --suppress-warnings "$out/cells.sv")
    read="read_liberty -lib $liberty
read_slang -f rtl/build_$build.f"
  fi

  # read_slang turns a variable that is never assigned into X, which check cannot see
  log=$out/${build}_drivers.log
  slang_clean -Wnone -Wunassigned-variable -Wundriven-net -f rtl/build_"$build".f "${cells[@]}" ||
    { drivers=failed; show; }

  log=$out/$build.log
  cat >"$out/$build.ys" <<EOF_YOSYS
$read
hierarchy -check -top il_l1calo
proc
check -assert
tee -q -o $out/${build}_stat.txt stat
tee -q -o $out/${build}_gate_latches.txt select -list $latches a:src=*il_clock_gate.sv:* %i
select -assert-none $latches a:src=*il_clock_gate.sv:* %d
EOF_YOSYS
  if ! yosys -q -l "$log" -s "$out/$build.ys" >/dev/null 2>&1; then
    grep -E 'ERROR|Warning|problem|error:' "$log" | head -n 40 || true
    echo "elab $build: yosys failed, undriven check $drivers, see $log"
    failed=1
    return
  fi
  awk -v build="$build" -v drivers="$drivers" -v gate_cell=$gate_cell \
    -v latches="$(grep -c . "$out/${build}_gate_latches.txt")" '
    $2 == "cells" && !cells { cells = $1 }
    $2 == "memory" && $3 == "bits" && !bits { bits = $1 }
    $2 ~ /^\$(a|s|al)?dff(e|sr|sre|ce)?$/ { flops += $1 }
    $2 == gate_cell { gates += $1 }
    END {
      printf "elab %s: %d cells, %d flip-flop cells, %d memory bits, %d gate cells, %d gate latches, ",
        build, cells, flops, bits, gates, latches
      print "undriven check " drivers ", yosys check clean"
    }' "$out/${build}_stat.txt"
}

for build in full formal; do
  "$step" "$build"
done
[ "$step" = elab ] || python3 scripts/check_doc_lists.py || failed=1
exit $failed
