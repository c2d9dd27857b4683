source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# worst setup and hold path of each path group at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 1 -format json \
      > $::env(REPORTS_DIR)/corner_${corner}_${delay}.json
    report_checks -corner $corner -path_delay $delay -group_path_count 1 -fields {fanout} \
      > $::env(REPORTS_DIR)/corner_${corner}_${delay}.rpt
  }
}
