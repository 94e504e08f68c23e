# Port reference clock through clock-tree synthesis

# Mark the virtual clock ideal again once the tree is built
# The tree step marks every clock propagated, the virtual one too, which drops the insertion
# delay that the port delays are taken from, and the stages after it read the SDC it writes.
rename clock_tree_synthesis chj_clock_tree_synthesis
proc clock_tree_synthesis {args} {
  chj_clock_tree_synthesis {*}$args
  unset_propagated_clock [get_clocks clk_io]
  set_clock_latency $::env(CHJ_CLOCK_LATENCY) [get_clocks clk_io]
}
