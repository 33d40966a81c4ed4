set case $::env(POWER_CASE)
set here [file dirname [file normalize [info script]]]

suppress_msg 1212
foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design il_l1calo
read_sdc $here/constraints.sdc

read_vcd -scope tb_power_replay/dut $case/activity.vcd
report_activity_annotation -report_unannotated > $case/annotation.txt
report_power -format json -digits 6 > $case/power.json
report_power -digits 4 > $case/power.txt

# split by unit
set units [get_cells {u_lnk_rx u_twr_cal u_eg_find u_jet_find u_esum u_obj_sort u_out_fmt u_ro_buf u_mon u_ctl}]
report_power -instances $units -format json > $case/units.json
