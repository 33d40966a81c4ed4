#!/usr/bin/env bash
# usage: syn/pnr.sh [reduced | il_<unit>], or BLOCK=<name> from make
set -euo pipefail
export TMPDIR=/tmp
case "${TERM:-dumb}" in
  dumb | "") export TERM=xterm ;;
esac

block=${1:-${BLOCK:-reduced}}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
export FLOW_HOME=$flow_home
flow_timeout=${PNR_TIMEOUT:-21600}
stage=${PNR_STAGE:-finish}
cores=$(nproc)
max_cores=${PNR_CORES:-4}
[ "$cores" -gt "$max_cores" ] && cores=$max_cores

fail() {
  echo "pnr: error: $*" >&2
  exit 1
}

case "$stage" in
  finish | synth) target=$stage ;;
  canonicalize) target=do-yosys-canonicalize ;;
  *) fail "PNR_STAGE must be finish, synth or canonicalize, not $stage" ;;
esac

for tool in make openroad yosys python3 timeout rsync; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
[ -f "$flow_home/Makefile" ] || fail "OpenROAD flow not found (FLOW_HOME=$flow_home)"

# design, parameters and sources
listed=$(python3 scripts/filelist.py --list rtl/il_l1calo.f) || fail "rtl/il_l1calo.f is incomplete"
sources=$listed
if [ "$block" = reduced ]; then
  top=il_l1calo
  top_params=$(sed -n 's/^ *-G *\([A-Z_]*\)=\([0-9]*\).*/\1 \2/p' rtl/build_formal.f | tr '\n' ' ')
  [ -n "$top_params" ] || fail "no parameter overrides found in rtl/build_formal.f"
  slang_args=""
else
  unit_list=rtl/${block#il_}/files.f
  [[ "$block" == il_* && -f "$unit_list" ]] || fail "no unit $block: $unit_list not found"
  unit_files=$(python3 scripts/filelist.py --list "$unit_list") || fail "$unit_list is incomplete"
  for file in $unit_files; do
    grep -qxF "$file" <<<"$listed" || sources+=$'\n'$file
  done
  top=$block
  top_params=""
  slang_args="--allow-toplevel-iface-ports"
fi

# The flow runs on a copy of the sources and of syn/, so that edits made
# while it runs do not reach a later stage.
work=${PNR_WORK:-build/pnr/$block}
[[ "$work" == build/* && "$work" != *..* ]] || fail "PNR_WORK must be a folder under build/, not $work"
work=$PWD/$work
rm -rf "$work"
mkdir -p "$work/src"
for file in $sources; do
  mkdir -p "$work/src/$(dirname "$file")"
  cp "$file" "$work/src/$file"
done
rsync -a syn/ "$work/syn/"
source_paths=""
for file in $sources; do
  source_paths+="$work/src/$file "
done

flow=(make -f "$flow_home/Makefile" "DESIGN_CONFIG=$work/syn/config.mk" "WORK_HOME=$work"
  "NUM_CORES=$cores" "IL_TOP=$top" "IL_BLOCK=$block" "IL_SOURCES=$source_paths"
  "IL_TOP_PARAMS=$top_params" "IL_SLANG_ARGS=$slang_args" "IL_SYN_DIR=$work/syn")

echo "pnr: $block (top $top ${top_params:+with $top_params}), $cores cores, log in $work/flow.log"
start=$(date +%s)
status=0
(cd "$work" && timeout "$flow_timeout" "${flow[@]}" "$target") >"$work/flow.log" 2>&1 || status=$?
elapsed=$(($(date +%s) - start))
if [ "$status" -ne 0 ]; then
  tail -n 30 "$work/flow.log"
  [ "$status" -eq 124 ] && fail "flow ran past ${flow_timeout} s"
  fail "flow failed after ${elapsed} s, see $work/flow.log"
fi

# synthesis only, for the array mapping, with no layout check or report
if [ "$stage" != finish ]; then
  memories=$(find "$work/objects" -name memories.txt | head -n 1)
  [ -n "$memories" ] || fail "no memories.txt under $work/objects"
  echo "pnr: $stage of $block took ${elapsed} s, arrays in $memories"
  awk '{count[$NF]++} END {for (result in count) print "pnr: " count[result] " " result}' "$memories"
  grep -q ' over_limit$' "$memories" && fail "an array above the limit was left in flip-flops"
  exit 0
fi

(cd "$work" && "${flow[@]}" run RUN_SCRIPT="$work/syn/pnr_check.tcl") >"$work/check.log" 2>&1 ||
  fail "layout check did not run, see $work/check.log"
python3 "$work/syn/pnr_report.py" --work "$work" --block "$block" --time "$elapsed"
