#!/usr/bin/env bash
# usage: syn/synth.sh [il_l1calo | reduced | il_<unit>], or make synth BLOCK=<name> SYN_PARAMS="NAME=VALUE ..."
set -euo pipefail
export TMPDIR=/tmp
# abc hangs without a usable terminal type
case "${TERM:-dumb}" in
  dumb | "") export TERM=xterm ;;
esac

block=${1:-${BLOCK:-il_l1calo}}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
params=$(echo ${SYN_PARAMS:-})
jobs=$(nproc)
[ "$jobs" -gt 4 ] && jobs=4

fail() {
  echo "synth: error: $*" >&2
  exit 1
}

for tool in yosys sta python3 gzip timeout; do
  command -v "$tool" >/dev/null 2>&1 || fail "$tool not found"
done
yosys -p 'help read_slang' </dev/null >/dev/null 2>&1 || fail "yosys has no read_slang"
[ -d "$nldm" ] || fail "asap7 liberty folder $nldm not found (FLOW_HOME=$FLOW_HOME)"
for param in $params; do
  [[ "$param" =~ ^[A-Z_]+=[0-9]+$ ]] || fail "SYN_PARAMS takes NAME=VALUE words, not $param"
done

# design and file list
case "$block" in
  il_l1calo) out=build/syn filelist=rtl/build_full.f ;;
  reduced) out=build/syn/reduced filelist=rtl/build_formal.f ;;
  *) out= ;;
esac
if [ -n "$out" ]; then
  [ -z "$params" ] || fail "SYN_PARAMS applies to a unit, the reduced build takes rtl/build_formal.f"
  top=il_l1calo mode=chip slang_args=
  python3 scripts/filelist.py "$filelist" || fail "$filelist is incomplete"
else
  unit_list=rtl/${block#il_}/files.f
  [[ "$block" == il_* && -f "$unit_list" ]] || fail "no unit $block: $unit_list not found"
  # a unit at other parameters has a folder of its own, named after them
  out=build/syn/$block
  [ -n "$params" ] && out+=_$(echo "$params" | tr 'A-Z ' 'a-z_' | tr -d =)
  top=$block mode=unit
  # a unit top has interface ports, which slang flattens to plain ports
  slang_args=--allow-toplevel-iface-ports
  mkdir -p "$out"
  filelist=$out/files.f
  listed=$(python3 scripts/filelist.py --list rtl/il_l1calo.f) || fail "rtl/il_l1calo.f is incomplete"
  unit_files=$(python3 scripts/filelist.py --list "$unit_list") || fail "$unit_list is incomplete"
  {
    echo "-f rtl/il_l1calo.f"
    for file in $unit_files; do
      grep -qxF "$file" <<<"$listed" || echo "$file"
    done
    for param in $params; do
      echo "-G$param"
    done
    echo "--top $block"
  } >"$filelist"
fi
mkdir -p "$out" build/syn/lib
rm -f "$out"/{netlist.v,stat.json,check.txt,memories.txt,timing*.txt,results.txt,sources.sha256} "$out"/abc_*

# make power, make gate and make pnr take the netlist as current while these files are unchanged
sources=$(python3 scripts/filelist.py --list "$filelist") || fail "$filelist is incomplete"
[ "$mode" = unit ] && sources+=$'\n'$filelist
sha256sum $sources syn/synth.sh syn/synth.tcl syn/fakeram.txt syn/fakeram_map.v >"$out/sources.sha256.tmp" ||
  fail "cannot read the sources of $filelist"

# slow corner, the compressed liberty files are unpacked into build/syn/lib
std_libs=()
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120; do
  lib=build/syn/lib/asap7sc7p5t_$name.lib
  [ -f "$nldm/asap7sc7p5t_$name.lib.gz" ] || fail "$nldm/asap7sc7p5t_$name.lib.gz not found"
  if [ ! -s "$lib" ] || [ "$nldm/asap7sc7p5t_$name.lib.gz" -nt "$lib" ]; then
    gzip -dc "$nldm/asap7sc7p5t_$name.lib.gz" >"$lib.tmp" && mv "$lib.tmp" "$lib"
  fi
  std_libs+=("$lib")
done
dff_lib=$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
std_libs+=("$dff_lib")
macro_libs=()
for macro in fakeram7_256x256 fakeram7_256x34 fakeram7_2048x39 fakeregfile_128x64; do
  macro_libs+=("$nldm/$macro.lib")
done
for lib in "$dff_lib" "${macro_libs[@]}"; do
  [ -f "$lib" ] || fail "$lib not found"
done

export SYN_TOP=$top SYN_MODE=$mode SYN_OUT=$out SYN_FILELIST=$filelist SYN_SLANG_ARGS=$slang_args \
  SYN_PERIOD=2777 SYN_DFF_LIB=$dff_lib SYN_STD_LIBS="${std_libs[*]}" SYN_MACRO_LIBS="${macro_libs[*]}"

echo "synth: $block (top $top, ${params:-default parameters}), logs in $out"
start=$(date +%s)
SYN_STEP=prepare timeout 7200 yosys -q -l "$out/yosys.log" -c syn/synth.tcl >/dev/null 2>&1 ||
  fail "yosys failed or ran past 7200 s, see $out/yosys.log"
# abc runs once per unit module, the modules in parallel
SYN_STEP=abc timeout 7200 xargs -P "$jobs" -L 1 bash -c \
  'SYN_INDEX=$0 yosys -q -l "$SYN_OUT/abc_$0.log" -c syn/synth.tcl >/dev/null 2>&1' \
  < <(cut -d ' ' -f 1 "$out/abc_modules.txt") || fail "abc failed or ran past 7200 s, see $out/abc_*.log"
SYN_STEP=finish timeout 7200 yosys -q -l "$out/yosys_finish.log" -c syn/synth.tcl >/dev/null 2>&1 ||
  fail "yosys failed or ran past 7200 s, see $out/yosys_finish.log"
synth_time=$(($(date +%s) - start))
mv "$out/sources.sha256.tmp" "$out/sources.sha256"

start=$(date +%s)
timeout 1200 sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1 ||
  fail "sta failed or ran past 1200 s, see $out/sta.log"
sta_time=$(($(date +%s) - start))

status=0
python3 syn/report.py synth "$out" "$top" || status=$?
[ -s "$out/results.txt" ] && echo "run time: yosys $synth_time s, sta $sta_time s" | tee -a "$out/results.txt"
exit "$status"
