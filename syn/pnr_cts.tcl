source [file join [file dirname [info script]] pnr_hold.tcl]

# A clock gate that drives a macro and flip-flops is copied, and the copy
# drives the macro alone. Clock tree synthesis would make the same split
# itself, but it puts its copy at the macro pin, and detailed placement
# cannot move it out of the tall fakeram7_2048x39 (DPL-0036 in il_ro_buf).
# The copy here starts on the place of the gate.
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  if {![string match ICG* [[$inst getMaster] getName]]} continue
  set net [[$inst findITerm GCLK] getNet]
  if {$net eq "NULL"} continue
  set macro_pins {}
  set other_pins 0
  foreach iterm [$net getITerms] {
    if {[$iterm getInst] eq $inst} continue
    if {[[[$iterm getInst] getMaster] isBlock]} {
      lappend macro_pins $iterm
    } else {
      incr other_pins
    }
  }
  if {[llength $macro_pins] == 0 || $other_pins == 0} continue
  set copy [odb::dbInst_create $block [$inst getMaster] "[$inst getName]_macro"]
  foreach pin {CLK ENA SE} {
    set signal [[$inst findITerm $pin] getNet]
    if {$signal ne "NULL"} {
      [$copy findITerm $pin] connect $signal
    }
  }
  set macro_net [odb::dbNet_create $block "[$net getName]_macro"]
  $macro_net setSigType CLOCK
  [$copy findITerm GCLK] connect $macro_net
  foreach iterm $macro_pins {
    $iterm disconnect
    $iterm connect $macro_net
  }
  $copy setOrient [$inst getOrient]
  $copy setLocation {*}[$inst getLocation]
  $copy setPlacementStatus PLACED
}

# A clock gate of up to 64 flip-flops is swapped for ICGx5 and drives them
# without a tree of its own. Clock tree synthesis would put a BUFx16f root
# buffer and two BUFx24 behind every ICGx1, and the short wires between them
# cost the detailed router more time than the rest of the cells around them.
# A gate that clocks a macro keeps its tree.
set gated {}
foreach inst [$block getInsts] {
  if {![string match ICG* [[$inst getMaster] getName]]} continue
  set net [[$inst findITerm GCLK] getNet]
  if {$net eq "NULL" || [llength [$net getITerms]] > 65} continue
  set macro 0
  foreach iterm [$net getITerms] {
    if {[[[$iterm getInst] getMaster] isBlock]} {
      set macro 1
    }
  }
  if {$macro} continue
  replace_cell [$inst getName] ICGx5_ASAP7_75t_R
  lappend gated [$net getName]
}
if {[llength $gated] > 0} {
  set_cts_config -skip_nets $gated
}
