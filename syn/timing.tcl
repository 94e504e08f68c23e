# Setup timing of the synthesized netlist

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Report the reset apart and leave it out of the rest
# The reset net is buffered only at placement, so its delay before then means little.
puts "timing: reset paths"
report_checks -path_delay max -corner WC -from [get_ports rst_n] -format summary
set_false_path -from [get_ports rst_n]

# Report the worst paths of the whole design
puts "timing: worst setup paths at the WC corner"
report_worst_slack -max
report_tns
report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 -format summary

# Report the worst paths between registers and macros
puts "timing: worst setup paths between registers"
set registers [all_registers]
report_checks -path_delay max -corner WC -from $registers -to $registers -group_path_count 10 \
  -endpoint_path_count 1 -format summary
report_checks -path_delay max -corner WC -from $registers -to $registers -fields {fanout cap slew}

# Group the paths by the unit that holds the endpoint
puts "timing: worst setup path per unit, from any start and from registers"
set units [lsort -unique [lmap cell [get_cells u_*] {lindex [split [get_full_name $cell] .] 0}]]
foreach unit $units {
  group_path -name $unit -to [get_cells $unit.*]
}
report_checks -path_delay max -corner WC -group_path_count 1 -format summary
report_checks -path_delay max -corner WC -from $registers -group_path_count 1 -format summary
