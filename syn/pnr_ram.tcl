source [file dirname [file normalize [info script]]]/ram_macros.tcl

memory -nomap
map_ram_macros $::env(OBJECTS_DIR)/memories.txt
