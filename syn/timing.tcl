# Worst setup paths of one flow stage, and after layout the sign-off figures
source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(BRL_STAGE)] ? $::env(BRL_STAGE) : "1_synth"}]
load_design $stage.odb $stage.sdc

# After layout the figures come from the extracted wires. Without them the
# timer sees pin loads only, which read 13 ps short on brl_key's hold.
if { $stage == "6_final" } {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    error "timing: $spef is missing"
  }
  read_spef $spef
}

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

# Sign-off figures after layout
if { $stage == "6_final" } {
  set block [ord::get_db_block]
  set microns [$block getDbUnitsPerMicron]
  set cells 0
  set macro_count 0
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    switch -glob [$master getType] {
      BLOCK* { incr macro_count }
      CORE_SPACER - CORE_WELLTAP - ENDCAP* { continue }
      default { incr cells }
    }
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
  }

  # A signal net with two or more pins and no wire was never routed
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [$net getITermCount] + [$net getBTermCount] >= 2 && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }

  set signoff [open $::env(REPORTS_DIR)/brl_signoff.rpt w]
  puts $signoff "cells $cells"
  puts $signoff "macros $macro_count"
  puts $signoff [format "area_um2 %.0f" $area]
  foreach corner {WC BC} {
    set scene [sta::find_scene $corner]
    puts $signoff [format "setup_%s_ps %.1f" $corner [expr {[sta::worst_slack_scene $scene max] * 1e12}]]
    puts $signoff [format "hold_%s_ps %.1f" $corner [expr {[sta::worst_slack_scene $scene min] * 1e12}]]
  }
  puts $signoff "unrouted_nets $unrouted"
  close $signoff
}
