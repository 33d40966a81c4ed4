source [file join [file dirname [info script]] pnr_hold.tcl]

# A clock gate of up to 64 flip-flops is swapped for ICGx5 and drives them
# without a tree of its own. Clock tree synthesis would put a BUFx16f root
# buffer and two BUFx24 behind every ICGx1, and the short wires between them
# cost the detailed router more time than the rest of the cells around them.
# A gate that also clocks a macro keeps its tree, because clock tree
# synthesis splits the macro from the flip-flops with a copy of the gate at
# the macro pin, which detailed placement cannot move out of the macro
# (DPL-0036 in il_ro_buf).
set gated {}
foreach inst [[ord::get_db_block] getInsts] {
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
