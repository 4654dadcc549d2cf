# Worst setup paths of one flow stage, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(BRL_STAGE)] ? $::env(BRL_STAGE) : "1_synth"}]
load_design $stage.odb $stage.sdc

# Resets are unbuffered until placement, so synthesis times data pins and outputs only.
# The SRAM macros are not registers to the timer, so their inputs are added by name.
if { $stage == "1_synth" } {
  set endpoints [concat [all_registers -data_pins] [all_outputs]]
} else {
  set endpoints [concat [all_registers] [all_outputs]]
}
set macros [get_cells -hierarchical -filter "ref_name =~ fake*"]
if { [llength $macros] > 0 } {
  set endpoints [concat $endpoints [get_pins -of_objects $macros -filter "direction == input"]]
}

set report $::env(REPORTS_DIR)/brl_setup_paths.rpt
report_worst_slack -max > $report
report_checks -path_delay max -to $endpoints -group_path_count 10 -endpoint_path_count 1 \
  -format end >> $report
report_checks -path_delay max -to $endpoints -fields {fanout} >> $report
