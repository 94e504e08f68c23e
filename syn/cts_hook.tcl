# Clock-tree synthesis with the port delays moved onto the tree

source [file join [file dirname [file normalize [info script]]] port_clock.tcl]

# Mark the virtual clock ideal again, because the tree step marks every clock propagated
rename clock_tree_synthesis chj_clock_tree_synthesis
proc clock_tree_synthesis {args} {
  chj_clock_tree_synthesis {*}$args
  unset_propagated_clock [get_clocks clk_io]
  estimate_parasitics -placement
  chj_port_clock::reference_ports
}
