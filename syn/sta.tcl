foreach lib $::env(WK_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(WK_NETLIST) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(WK_SDC)

# The reset net is buffered only at placement, so before placement the data
# pins are timed alone.
set_false_path -from [get_ports rst_n]

set out $::env(WK_REPORTS)
report_checks -path_delay max -group_path_count 10 -format full -digits 1 > $out/sta_worst.txt
report_checks -path_delay max -group_path_count $::env(WK_PATHS) -endpoint_path_count 1 -unique_paths_to_endpoint -format json > $out/sta_paths.json
report_checks -path_delay min -group_path_count $::env(WK_PATHS) -endpoint_path_count 1 -unique_paths_to_endpoint -format json > $out/sta_hold.json
report_wns > $out/sta_summary.txt
report_tns >> $out/sta_summary.txt
report_worst_slack -min >> $out/sta_summary.txt
