# Port reference clock through clock-tree synthesis

# Give the virtual clock the insertion delay of the built tree
# The tree step marks every clock propagated, the virtual one too, which drops the latency that
# the port delays are taken from, and the stages after it read the SDC it writes. The far-side
# register of a port sits behind a tree of about this unit's depth, so the virtual clock takes
# the earliest and latest arrival of the clock at this unit's registers and macros. A fixed
# figure put the outputs of a shallow tree (chj_hist, about 200 ps) 450 ps early for hold.
rename clock_tree_synthesis chj_clock_tree_synthesis
proc clock_tree_synthesis {args} {
  chj_clock_tree_synthesis {*}$args
  unset_propagated_clock [get_clocks clk_io]
  estimate_parasitics -placement

  set early {}
  set late {}
  foreach pin [get_pins -of_objects [all_registers] -filter "is_register_clock == 1"] {
    set min_arrival [get_property $pin arrival_min_rise]
    set max_arrival [get_property $pin arrival_max_rise]
    if {$early eq {} || $min_arrival < $early} {
      set early $min_arrival
    }
    if {$late eq {} || $max_arrival > $late} {
      set late $max_arrival
    }
  }
  if {$early eq {}} {
    error "cts_latency: no register clock pin to measure the tree on"
  }

  set_clock_latency -min $early [get_clocks clk_io]
  set_clock_latency -max $late [get_clocks clk_io]
  puts [format "cts_latency: port clock latency %.1f ps early, %.1f ps late" $early $late]
}
