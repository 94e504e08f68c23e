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

# Count the registers and macros of each unit
# Synthesis flattens the design and renames the combinational cells, so only registers and macros
# keep the name of their unit; every other cell is counted under top.
puts "timing: registers and macros per unit, other cells under top"
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
array set unit_cells {}
array set unit_area {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  set unit [lindex [split $name .] 0]
  if {![string match u_* $unit]} {
    set unit top
  }
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
}
foreach unit [lsort [array names unit_cells]] {
  puts [format "%-16s %8d cells %12.1f um2" $unit $unit_cells($unit) $unit_area($unit)]
}
