yosys -import

# SYN_STEP is prepare, abc (one module, run in parallel by synth.sh) or finish
set step $::env(SYN_STEP)
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set flow $::env(FLOW_HOME)
set here [file dirname [file normalize [info script]]]
source $here/ram_macros.tcl
set std_libs $::env(SYN_STD_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set clock_gate_min_flops 8

set lib_args {}
foreach lib $std_libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}

# cells and macros as black boxes
if {$step ne "abc"} {
  foreach lib [concat $std_libs $macro_libs] {
    read_liberty -lib $lib
  }
}

if {$step eq "prepare"} {
  read_slang --keep-hierarchy {*}$::env(SYN_SLANG_ARGS) -f $::env(SYN_FILELIST)
  hierarchy -check -top $top

  # one module per unit below the top, flat inside
  set units {}
  if {$::env(SYN_MODE) eq "chip"} {
    set units [selection_list -list-mod $top/c:* %M]
    foreach module $units {
      setattr -mod -set keep_hierarchy 1 $module
    }
  }
  flatten
  opt_clean -purge
  set unit_file [open $out/units.txt w]
  foreach module $units {
    foreach path [selection_list $top/t:$module] {
      puts $unit_file "unit [lindex [split $path /] end] $module"
    }
  }
  close $unit_file

  synth -top $top -booth -run coarse:fine
  map_ram_macros $out/memories.txt
  synth -top $top -noabc -run fine:check -extra-map $flow/platforms/common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
  opt -purge
  yosys rename -wire

  # clock gates from the load enables
  # The clockgate pass drops the enable of a gated flip-flop, which is wrong
  # where the synchronous reset overrides the enable. dfflegalize therefore
  # first turns those flip-flops into ones whose enable also covers the reset
  # (enable or reset). opt_merge and opt_clean then give a group one enable
  # wire again, because clockgate groups flip-flops by wire, not by net.
  dfflegalize -cell {$_DFF_?_} 01 -cell {$_DFFE_??_} 01 -cell {$_SDFF_???_} 01 \
    -cell {$_SDFFCE_????_} 01 -cell {$_DLATCH_?_} 01
  opt_merge
  opt_clean
  clockgate -pos ICGx1_ASAP7_75t_R ENA:CLK:GCLK -tie_lo SE -min_net_size $::clock_gate_min_flops
  opt_clean

  # flip-flops and latches at the slow corner
  techmap -map $flow/platforms/asap7/yoSys/cells_latch_R.v
  dfflibmap -liberty $::env(SYN_DFF_LIB) {*}$dont_use_args
  opt
  setundef -zero

  # one file per module for the parallel abc step
  set modules [concat $units [list $top]]
  set module_file [open $out/abc_modules.txt w]
  set index 0
  foreach module $modules {
    puts $module_file "$index $module"
    select $module
    write_rtlil -selected $out/abc_in_$index.il
    select -clear
    incr index
  }
  close $module_file
}

if {$step eq "abc"} {
  set index $::env(SYN_INDEX)
  read_rtlil $out/abc_in_$index.il
  set constraints [open $out/abc_$index.constr w]
  puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $constraints "set_load 3.898"
  close $constraints
  abc -script $flow/scripts/abc_speed.script {*}$lib_args {*}$dont_use_args \
    -constr $out/abc_$index.constr -D $::env(SYN_PERIOD)
  write_rtlil $out/abc_out_$index.il
}

if {$step eq "finish"} {
  set module_file [open $out/abc_modules.txt]
  foreach line [split [string trim [read $module_file]] "\n"] {
    read_rtlil $out/abc_out_[lindex $line 0].il
  }
  close $module_file
  hierarchy -check -top $top
  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
  insbuf -buf BUFx2_ASAP7_75t_R A Y

  tee -o $out/check.txt check -mapped
  set stat_args $lib_args
  foreach lib $macro_libs {
    lappend stat_args -liberty $lib
  }
  tee -q -o $out/stat.json stat -json {*}$stat_args
  write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
}
