# Timing of a synthesized or routed design

source $::env(SCRIPTS_DIR)/load.tcl

# Load the netlist after synthesis, or the routed design with its extracted parasitics
set stage [expr {[info exists ::env(CHJ_TIMING_STAGE)] ? $::env(CHJ_TIMING_STAGE) : "synth"}]
if {$stage eq "synth"} {
  load_design 1_2_yosys.v 1_synth.sdc
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [get_clocks clk]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "timing: unknown stage $stage"
}

# Report the reset apart and leave it out of the rest before placement
# The reset net is buffered only at placement, so its delay before then means little.
set reset [get_ports -quiet rst_n]
if {$stage eq "synth" && [llength $reset] > 0} {
  puts "timing: reset paths"
  report_checks -path_delay max -corner WC -from $reset -format summary
  set_false_path -from $reset
}

# Print worst and total slack of each corner in one line each
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts [format "chj-slack: %s %s worst %.1f total %.1f" $corner $check $worst $total]
  }
}

# Report the worst setup path of each kind at the WC corner
set sequential [all_registers]
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach {kind from to} [list reg-to-reg $sequential $sequential in-to-reg $inputs $sequential \
    reg-to-out $sequential $outputs in-to-out $inputs $outputs] {
  puts "chj-path: $kind"
  if {[llength $from] == 0 || [llength $to] == 0} {
    puts "chj-path-none: $kind"
    continue
  }
  report_checks -path_delay max -corner WC -from $from -to $to -format summary
  report_checks -path_delay max -corner WC -from $from -to $to -fields {fanout cap slew}
}

# List every endpoint whose worst setup path has less than 250 ps of slack
puts "chj-tight: setup paths below 250 ps at the WC corner"
report_checks -path_delay max -corner WC -slack_max 250 -group_path_count 100000 \
  -endpoint_path_count 1 -format summary
puts "chj-tight-end"

# Group the setup paths by the unit that holds the endpoint register, where synthesis kept units
set unit_pins [dict create]
set kept_units [expr {[info exists ::env(SYNTH_HIERARCHICAL)] && $::env(SYNTH_HIERARCHICAL)}]
foreach pin [expr {$kept_units ? [all_registers -data_pins] : {}}] {
  set name [get_full_name $pin]
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    dict lappend unit_pins $unit $pin
  }
}
if {[dict size $unit_pins] > 0} {
  puts "chj-units: worst setup path per unit at the WC corner"
  dict for {unit pins} $unit_pins {
    group_path -name $unit -to $pins
  }
  report_checks -path_delay max -corner WC -group_path_count 1 -format summary
}

# Check hold at the ports of a routed design with each far register at the other end of the tree
if {$stage eq "final"} {
  source [file join [file dirname [file normalize [info script]]] port_clock.tcl]
  chj_port_clock::opposite_hold
  foreach corner {WC BC} {
    set scene [sta::find_scene $corner]
    set worst [expr {[sta::worst_slack_scene $scene min] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene min] * 1e12}]
    puts [format "chj-far-hold: %s worst %.1f total %.1f" $corner $worst $total]
  }
}
