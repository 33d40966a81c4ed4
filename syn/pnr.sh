#!/usr/bin/env bash
# usage: make pnr [BLOCK=reduced | BLOCK=il_<unit>]
set -euo pipefail
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb | "") export TERM=xterm ;;
esac

block=${BLOCK:-reduced}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
stage=${PNR_STAGE:-finish}
resume=${PNR_RESUME:-0}
cores=$(nproc)
[ "$cores" -gt "${PNR_CORES:-4}" ] && cores=${PNR_CORES:-4}

fail() {
  echo "pnr: error: $*" >&2
  exit 1
}

case "$stage" in
  floorplan | place | cts | grt | finish) ;;
  *) fail "PNR_STAGE must be floorplan, place, cts, grt or finish, not $stage" ;;
esac
[ "$resume" = 0 ] || [ "$resume" = 1 ] || fail "PNR_RESUME must be 0 or 1, not $resume"
for tool in make openroad yosys python3 timeout sha256sum /usr/bin/time; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
[ -f "$FLOW_HOME/Makefile" ] || fail "OpenROAD flow not found (FLOW_HOME=$FLOW_HOME)"

# reduced build parameters for a unit, from rtl/build_formal.f
formal_params() {
  local name value wanted=" $* "
  while read -r name value; do
    [[ "$wanted" == *" $name "* ]] && echo -n "$name=$value "
  done < <(sed -n 's/^ *-G *\([A-Z_]*\)=\([0-9]*\).*/\1 \2/p' rtl/build_formal.f)
  return 0
}

# Units well above 40,000 cells are laid out smaller. At the reduced geometry
# a pipeline bank of il_ro_buf holds 256 x 16 bits, exactly 4,096, and would
# stay in flip-flops. A halo of one tower gives it 16 core towers and 64-bit
# rows, so that its pipeline and derandomizer arrays are placed as SRAM macros.
# il_twr_cal takes about 3,100 cells a tower and is laid out at four rows and
# columns with a halo of one, with every tower stage, multiplier and class
# coder in place. Rows come in link pairs, and two rows would leave no halo.
# Columns add no towers, so the grid is kept square.
case "$block" in
  il_lnk_rx) size=$(formal_params ROWS COLS) ;;
  il_twr_cal) size="ROWS=4 COLS=4 HALO=1" ;;
  il_mon) size=$(formal_params ROWS COLS HALO PLANES) ;;
  il_ro_buf) size="$(formal_params ROWS COLS)HALO=1 PIPE_DEPTH=512 DERAND_EVENTS=16" ;;
  *) size="" ;;
esac
size=${PNR_PARAMS-$size}
size=$(echo $size)
for param in $size; do
  [[ "$param" =~ ^[A-Z_]+=[0-9]+$ ]] || fail "PNR_PARAMS takes NAME=VALUE words, not $param"
done
if [ "$block" = reduced ]; then
  top=il_l1calo
  [ -z "$size" ] || fail "PNR_PARAMS applies to a unit, the reduced build takes rtl/build_formal.f"
else
  [[ "$block" == il_* && -f rtl/${block#il_}/files.f ]] || fail "no unit $block: rtl/${block#il_}/files.f not found"
  top=$block
fi

# A resumed run continues in its own folder, with the netlist and scripts it
# started with, from the last stage the flow finished.
work=$PWD/build/pnr/$block
if [ "$resume" = 1 ]; then
  [ -s "$work/size.txt" ] || fail "no run to resume in $work"
  echo "pnr: resuming $block in $work, started on commit $(cat "$work/commit.txt")"
else
  # The layout starts from the netlist of make synth at the layout size, with its
  # clock gates and macros, so that it holds the logic that make power measures.
  # The folder name follows syn/synth.sh.
  syn_out=build/syn/$block
  [ -n "$size" ] && syn_out+=_$(echo "$size" | tr 'A-Z ' 'a-z_' | tr -d =)
  current() {
    [ -s "$syn_out/netlist.v" ] && [ -s "$syn_out/sources.sha256" ] &&
      sha256sum --quiet --status -c "$syn_out/sources.sha256"
  }
  if current; then
    echo "pnr: using the netlist in $syn_out, its sources are unchanged"
  else
    echo "pnr: the netlist in $syn_out is missing or its sources changed, running make synth"
    # a timing failure before placement still leaves a netlist to lay out
    SYN_PARAMS="$size" bash syn/synth.sh "$block" || echo "pnr: make synth failed, see $syn_out/results.txt"
    current || fail "make synth wrote no current netlist in $syn_out"
  fi

  # The flow runs on a copy of the netlist and syn/, so that edits made while it
  # runs do not reach a later stage.
  rm -rf "$work"
  mkdir -p "$work"
  cp -r syn "$work/syn"
  cp "$syn_out/netlist.v" "$work/netlist.v"
  git rev-parse HEAD >"$work/commit.txt" 2>/dev/null || echo unknown >"$work/commit.txt"
  git status --porcelain --untracked-files=no -- rtl syn >"$work/changes.txt" 2>/dev/null || true
fi

flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$work/syn/config.mk" "WORK_HOME=$work"
  "NUM_CORES=$cores" "IL_TOP=$top" "IL_BLOCK=$block" "IL_SYN_DIR=$work/syn" "IL_NETLIST=$work/netlist.v")

echo "pnr: $block (top $top, ${size:-default parameters}), $cores cores, up to $stage, log in $work/flow.log"
start=$(date +%s)
run_flow() {
  local status=0
  (cd "$work" && timeout 21600 /usr/bin/time -a -v -o "$work/time.txt" "${flow[@]}" "$@") \
    >>"$work/flow.log" 2>&1 || status=$?
  if [ "$status" -ne 0 ]; then
    tail -n 30 "$work/flow.log"
    [ "$status" -eq 124 ] && fail "flow ran past 21600 s"
    fail "flow failed after $(($(date +%s) - start)) s, see $work/flow.log"
  fi
}

# the die follows from the cell area and the port count of the netlist
if [ "$resume" = 0 ]; then
  run_flow synth
  cmp -s "$work/netlist.v" "$work/results/asap7/$block/base/1_2_yosys.v" ||
    fail "the flow did not take the netlist of make synth as it is (1_2_yosys.v differs)"
  run_flow run RUN_SCRIPT="$work/syn/pnr_size.tcl"
fi
read -r die core < <(sed -n 's/.* die \([0-9]*\) core \([0-9]*\)$/\1 \2/p' "$work/size.txt" 2>/dev/null) ||
  fail "no die size in $work/size.txt, see $work/flow.log"
echo "pnr: $(cat "$work/size.txt")"
flow+=("IL_DIE=$die" "IL_CORE=$core")

# The flow's do- targets run a stage without rebuilding the ones before it,
# which its file targets would do for a folder that has been resumed.
if [ "$resume" = 1 ]; then
  results=$work/results/asap7/$block/base
  names=(place cts grt route finish)
  targets=("do-place" "do-cts" "do-5_1_grt" "do-5_2_route do-5_3_fillcell do-5_route do-5_route.sdc" "do-finish")
  first=-1
  for file in 5_route 5_1_grt 4_cts 3_place 2_floorplan; do
    first=$((first + 1))
    [ -s "$results/$file.odb" ] && break
  done
  [ -s "$results/2_floorplan.odb" ] || fail "no finished floorplan in $results, start the run again"
  first=$((4 - first))
  last=4
  for index in "${!names[@]}"; do
    [ "${names[index]}" = "$stage" ] && last=$index
  done
  steps=()
  for ((index = first; index <= last; index++)); do
    steps+=(${targets[index]})
  done
  echo "pnr: resuming with ${steps[*]}"
  [ ${#steps[@]} -eq 0 ] || run_flow "${steps[@]}"
else
  run_flow "$stage"
fi

# a run stopped at an earlier stage has no routed design to check
if [ "$stage" != finish ]; then
  echo "pnr: $stage of $block took $(($(date +%s) - start)) s, not checked, see $work/reports and $work/logs"
  exit 0
fi
(cd "$work" && "${flow[@]}" run RUN_SCRIPT="$work/syn/pnr_check.tcl") >"$work/check.log" 2>&1 ||
  fail "layout check did not run, see $work/check.log"
python3 "$work/syn/report.py" pnr "$work" "$block"
