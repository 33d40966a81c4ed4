yosys -import
source [file dirname [file normalize [info script]]]/ram_macros.tcl

set out $::env(RAM_CHECK_OUT)
foreach lib [concat $::env(SYN_DFF_LIB) $::env(SYN_MACRO_LIBS)] {
  read_liberty -lib $lib
}
read_slang rtl/lib/il_clock_gate.sv rtl/lib/il_ram_1p.sv rtl/lib/il_ram_1r1w.sv syn/ram_check_dut.sv --top il_ram_check_dut
hierarchy -check -top il_ram_check_dut
flatten
synth -top il_ram_check_dut -run coarse:fine
map_ram_macros $out/memories.txt
opt_clean
yosys rename il_ram_check_dut il_ram_check_mapped
write_verilog -noattr $out/mapped.v
