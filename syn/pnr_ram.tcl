source [file dirname [file normalize [info script]]]/ram_macros.tcl

# The flow calls this straight after read_slang, where a read register still
# takes its enable through a feedback multiplexer. memory_dff merges only a
# register whose enable opt_dff has folded in, and the macro rules have
# synchronous read ports only, so run the opt passes that precede memory in
# the coarse part of synth, as make synth does.
opt_expr
opt_clean
opt -nodffe -nosdff
opt

memory -nomap
map_ram_macros $::env(OBJECTS_DIR)/memories.txt
