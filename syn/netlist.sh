# sourced by syn/gate.sh and syn/power.sh, which set target, out and syn_out

fail() {
  echo "$target: error: $*" >&2
  exit 1
}

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM

# the netlist of make synth, made again when a file that synthesis read has changed
current() {
  [ -s "$syn_out/netlist.v" ] && [ -s "$syn_out/sources.sha256" ] &&
    sha256sum --quiet --status -c "$syn_out/sources.sha256"
}

take_netlist() {
  [ -d "$nldm" ] || fail "asap7 liberty folder $nldm not found (FLOW_HOME=$FLOW_HOME)"
  if current; then
    echo "$target: using the netlist of the last make synth, its sources are unchanged"
  else
    echo "$target: the netlist is missing or its sources changed, running make synth"
    # a timing failure still leaves a netlist to simulate
    bash syn/synth.sh || echo "$target: make synth failed, see $syn_out/results.txt"
    current || fail "make synth wrote no current netlist"
  fi
}

# slow corner, the combinational libraries as make synth unpacked them
read_std_libs() {
  local name lib
  std_libs=()
  for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
    SIMPLE_RVT_SS_nldm_211120; do
    lib=$syn_out/lib/asap7sc7p5t_$name.lib
    [ -s "$lib" ] || fail "$lib not found, it is unpacked by make synth"
    std_libs+=("$lib")
  done
  std_libs+=("$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib")
}

# cell models from the Liberty functions
write_cell_models() {
  local lib read_libs=""
  for lib in "${std_libs[@]}"; do
    read_libs+="read_liberty -ignore_miss_func $lib; "
  done
  yosys -q -l "$out/cells.log" -p "$read_libs write_verilog -noattr $out/cells.v" >/dev/null 2>&1 ||
    fail "cell models not written, see $out/cells.log"
}
