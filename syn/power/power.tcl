foreach lib $::env(PWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PWR_NETLIST)
link_design $::env(PWR_TOP)
read_sdc $::env(PWR_SDC)

read_vcd -scope $::env(PWR_TOP) $::env(PWR_VCD)
report_activity_annotation > $::env(PWR_OUT)_annotation.rpt

report_power -digits 6 > $::env(PWR_OUT)_total.rpt
report_power -digits 6 -format json > $::env(PWR_OUT)_total.json
report_power -digits 6 -format json -instances [get_cells *] > $::env(PWR_OUT)_instances.json
