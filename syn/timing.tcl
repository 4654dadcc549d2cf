# Timing figures of one flow stage
source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(BRL_STAGE)] ? $::env(BRL_STAGE) : "1_synth"}]
load_design $stage.odb $stage.sdc

# Extracted wires after layout
# Without them the timer sees pin loads only, which read 13 ps short on
# brl_key's hold.
if { $stage == "6_final" } {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if { ![file exists $spef] } {
    error "timing: $spef is missing"
  }
  read_spef $spef
}

# Buffering before placement
# The reset and the address of a large bank hang thousands of pins on one gate
# after synthesis, so we buffer to the Liberty's slew and capacitance limits as
# layout would. Plain repair_design only resizes an unplaced netlist, hence
# -pre_placement, which buffers without wires.
if { $stage == "1_synth" } {
  set_dont_use $::env(DONT_USE_CELLS)
  set cells_before [sta::network_leaf_instance_count]
  repair_design -pre_placement
  set buffers [expr {[sta::network_leaf_instance_count] - $cells_before}]
}

proc worst_slack_ps { args } {
  set worst ""
  foreach path [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1] {
    set slack [$path slack]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst == "" } {
    error "timing: no timed path for $args"
  }
  return [format "%.0f" [sta::time_sta_ui $worst]]
}

# Endpoints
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

# Figures after buffering
if { $stage == "1_synth" } {
  set summary [open $::env(REPORTS_DIR)/brl_timing.rpt w]
  puts $summary "Wires are not modelled before placement: cells, pin loads and buffers only."
  puts $summary "buffers_added $buffers"
  puts $summary "instances_buffered [sta::network_leaf_instance_count]"
  puts $summary "setup_clocked_ps [worst_slack_ps -path_delay max -to $endpoints -path_group clk]"
  set reset_pins [all_registers -async_pins]
  puts $summary "recovery_ps [worst_slack_ps -path_delay max -to $reset_pins]"
  puts $summary "removal_ps [worst_slack_ps -path_delay min -to $reset_pins]"
  report_checks -path_delay min -to $reset_pins -fields {fanout} >> $report

  # Banks of more than 32 macros
  # Such a bank spans about a millimetre once placed, so its paths keep 500 ps
  # for the wires that this report cannot see.
  foreach macro $macros {
    regsub {[./]g_macros[./].*$} [get_full_name $macro] {} bank
    lappend bank_macros($bank) $macro
  }
  set detail $::env(REPORTS_DIR)/brl_bank_paths.rpt
  file delete $detail
  set large_banks 0
  foreach bank [lsort [array names bank_macros]] {
    set bank_cells $bank_macros($bank)
    if { [llength $bank_cells] <= 32 } {
      continue
    }
    set inputs [get_pins -of_objects $bank_cells -filter "direction == input"]
    set outputs [get_pins -of_objects $bank_cells -filter "direction == output"]
    set line "bank $bank macros [llength $bank_cells]"
    foreach {side option pins} [list in -to $inputs out -through $outputs] {
      set slack [worst_slack_ps -path_delay max $option $pins]
      append line " ${side}_ps $slack [expr {$slack >= 500 ? "meets" : "fails"}]"
      report_checks -path_delay max $option $pins -fields {fanout} >> $detail
    }
    puts $summary $line
    incr large_banks
  }
  puts $summary "banks_over_32 $large_banks"

  # Port budgets
  # Each port is put on the row of syn/ports.tcl whose delays it has in the
  # constraints that the timer read, so a row count shows what was applied
  # rather than what the boundary rule meant.
  source $::env(BRL_ROOT)/syn/ports.tcl
  set design [current_design]
  puts $summary "design $design"
  puts $summary "block_top [expr {$design in {brl_top brl_tm_top}}]"

  set file [open $::env(RESULTS_DIR)/$stage.sdc]
  foreach line [split [read $file] "\n"] {
    if { [regexp {^set_(input|output)_delay (-?[0-9.]+) (.*)\[get_ports \{(.+)\}\]$} $line -> kind value options names] } {
      set bounds {max min}
      regexp -- {-(max|min) } $options -> bounds
      foreach name $names {
        foreach bound $bounds {
          set delay($kind,$bound,$name) [expr {round($value)}]
        }
      }
    }
  }
  close $file

  foreach {boundary input_max input_min output_max output_min} $::brl_port_budgets {
    set row(input,$input_max,$input_min) $boundary
    set row(output,$output_max,$output_min) $boundary
    set count($boundary,input) 0
    set count($boundary,output) 0
  }
  set count(none,input) 0
  set count(none,output) 0
  foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports {
      set name [get_full_name $port]
      set boundary none
      if { [info exists delay($kind,max,$name)] && [info exists delay($kind,min,$name)] } {
        set key $kind,$delay($kind,max,$name),$delay($kind,min,$name)
        if { [info exists row($key)] } {
          set boundary $row($key)
        }
        if { $kind == "input" } {
          lappend inputs_at($delay(input,max,$name)) $port
        }
      }
      incr count($boundary,$kind)
    }
  }
  foreach {boundary input_max input_min output_max output_min} $::brl_port_budgets {
    puts $summary "port_budget $boundary $input_max $input_min $output_max $output_min\
      $count($boundary,input) $count($boundary,output)"
  }
  puts $summary "off_table_ports [expr {$count(none,input) + $count(none,output)}]"
  foreach {kind flags} {inputs {1 0} outputs {0 1}} {
    set problems 0
    foreach problem [sta::check_timing_cmd {*}$flags 0 0 0 0 0] {
      incr problems [expr {[llength $problem] - 1}]
    }
    puts $summary "unconstrained_$kind $problems"
  }
  set rst_paths [find_timing_paths -path_delay min_max -from [get_ports rst_n] \
    -group_path_count 1 -endpoint_path_count 1]
  puts $summary "rst_n_timed_paths [llength $rst_paths]"

  # A path from an input port to an output port leaves its logic the required
  # time at the output less the delay at the input, which must not be negative.
  set over_budget 0
  set least ""
  set output_count [llength [all_outputs]]
  foreach input_max [array names inputs_at] {
    foreach path_end [find_timing_paths -path_delay max -from $inputs_at($input_max) -to [all_outputs] \
        -group_path_count $output_count -endpoint_path_count 1] {
      set pins [[$path_end path] pins]
      set from [get_full_name [lindex $pins end]]
      set to [get_full_name [lindex $pins 0]]
      set left [expr {round([sta::time_sta_ui [$path_end data_required_time]] - $input_max)}]
      if { $left < 0 } {
        incr over_budget
        puts $summary "over_budget $from $to $left"
      }
      if { $least == "" || $left < [lindex $least end] } {
        set least [list $from $to $left]
      }
    }
  }
  if { $least != "" } {
    puts $summary "inout_least [join $least]"
  }
  puts $summary "over_budget_paths $over_budget"
  close $summary
}

# Sign-off figures after layout
if { $stage == "6_final" } {
  set block [ord::get_db_block]
  set microns [$block getDbUnitsPerMicron]
  set cells 0
  set macro_count 0
  set hardened {}
  set area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    switch -glob [$master getType] {
      BLOCK* {
        if { [string match fake* [$master getName]] } {
          incr macro_count
        } else {
          lappend hardened $inst
        }
      }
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

  # Clock arrival at the pin that the port delays refer to
  set insertion_file $::env(RESULTS_DIR)/brl_insertion.txt
  if { ![file exists $insertion_file] } {
    error "timing: $insertion_file is missing"
  }
  set file [open $insertion_file]
  array set insertion [read $file]
  close $file

  set signoff [open $::env(REPORTS_DIR)/brl_signoff.rpt w]
  puts $signoff "cells $cells"
  puts $signoff "macros $macro_count"
  puts $signoff "hardened [llength $hardened]"
  puts $signoff [format "area_um2 %.0f" $area]
  puts $signoff "ports [llength [$block getBTerms]]"

  set paths $::env(REPORTS_DIR)/brl_signoff_paths.rpt
  file delete $paths
  foreach corner {WC BC} {
    if { ![info exists insertion(insertion_${corner}_ps)] } {
      error "timing: no insertion delay for $corner"
    }
    set scene [sta::find_scene $corner]
    puts $signoff "insertion_${corner}_ps $insertion(insertion_${corner}_ps)"
    puts $signoff [format "setup_%s_ps %.1f" $corner [expr {[sta::worst_slack_scene $scene max] * 1e12}]]
    puts $signoff [format "hold_%s_ps %.1f" $corner [expr {[sta::worst_slack_scene $scene min] * 1e12}]]
    report_checks -path_delay max -scenes $corner -fields {fanout} >> $paths
    report_checks -path_delay min -scenes $corner -fields {fanout} >> $paths

    # Worst path between two hardened units, through the glue or not
    if { [llength $hardened] > 0 } {
      set units [get_cells [lmap inst $hardened { $inst getName }]]
      set outputs [get_pins -of_objects $units -filter "direction == output"]
      set inputs [get_pins -of_objects $units -filter "direction == input"]
      foreach {check kind} {max setup min hold} {
        set path_end [lindex [find_timing_paths -path_delay $check -through $outputs -to $inputs \
          -scenes $corner -group_path_count 1 -endpoint_path_count 1] 0]
        if { $path_end == "" } {
          error "timing: no path between hardened units at $corner"
        }
        puts $signoff [format "inter_unit_%s_%s_ps %.1f" $kind $corner \
          [sta::time_sta_ui [$path_end slack]]]
        # The path lists its pins from the endpoint back
        set pins [[$path_end path] pins]
        puts $signoff "inter_unit_${kind}_${corner}_path [get_full_name [lindex $pins end]]\
          [get_full_name [lindex $pins 0]]"
        report_checks -path_delay $check -through $outputs -to $inputs -scenes $corner \
          -fields {fanout} >> $paths
      }
    }
  }
  puts $signoff "unrouted_nets $unrouted"
  close $signoff
}
