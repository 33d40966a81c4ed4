# global, because the flow sources this file inside a procedure
set ::ram_macro_dir [file dirname [file normalize [info script]]]
set ::ram_macro_max_bits 4096

proc selection_list {args} {
  if {[lindex $args 0] ne "-list-mod"} {
    set args [linsert $args 0 -list]
  }
  set text [tee -q -s result.string select {*}$args]
  return [lsearch -all -inline -not [split [string trim $text] "\n"] {}]
}

# generate names hold brackets, which select reads as a glob class
proc selection_pattern {path} {
  return [string map {[ ? ] ?} $path]
}

# Arrays above the flow limit go to the fakeram macros. Up to 34 bits and 256
# words they take the side-row macro, up to 39 bits the deep side macro. An
# array with separate read and write addresses is left by the one-port macros
# and goes to the register file instead. An array that no macro can take stays
# in flip-flops and is listed as over_limit in the report.
proc map_ram_macros {report} {
  set library $::ram_macro_dir/fakeram.txt
  set memories {}
  foreach path [selection_list t:\$mem_v2] {
    set module [lindex [split $path /] 0]
    set cell [join [lrange [split $path /] 1 end] /]
    set width [rtlil::get_param -uint $module $cell WIDTH]
    set depth [rtlil::get_param -uint $module $cell SIZE]
    if {$width * $depth <= $::ram_macro_max_bits} {
      lappend memories [list $module $cell $depth $width flops]
      continue
    }
    if {$width <= 34 && $depth <= 256} {
      memory_libmap -lib $library -D SIDE_ROW [selection_pattern $path]
    } elseif {$width <= 39} {
      memory_libmap -lib $library -D SIDE_ARRAY [selection_pattern $path]
    } else {
      memory_libmap -lib $library [selection_pattern $path]
    }
    if {[lsearch -exact [selection_list t:\$mem_v2] $path] >= 0} {
      memory_libmap -lib $library -D REGISTER_FILE [selection_pattern $path]
    }
    lappend memories [list $module $cell $depth $width macro]
  }
  techmap -map $::ram_macro_dir/fakeram_map.v

  set unmapped [selection_list t:\$mem_v2]
  set file [open $report w]
  foreach entry $memories {
    lassign $entry module cell depth width result
    if {$result eq "macro" && [lsearch -exact $unmapped $module/$cell] >= 0} {
      set result over_limit
    }
    puts $file "memory $module $cell $depth $width $result"
  }
  close $file
}
