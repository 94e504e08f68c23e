# Port reference clock through clock-tree synthesis

# Take the port delays from the built tree, at each corner on its own
# Before the tree exists, the port delays of syn/constraint.sdc are taken from the virtual clock
# clk_io, which carries the ideal latency that the core clock carries. Once the tree is built,
# that one latency figure no longer fits: OpenSTA gives a clock one latency for all corners, so a
# figure measured on the slow tree put the outputs' hold check at the fast corner late by the
# difference between the two corners' trees. The far-side register of a port hangs on a tree of about this unit's depth, so each port
# delay is instead referenced to the clock pin of one of this unit's registers, whose arrival the
# timer propagates at each corner: outputs to the pin the tree reaches first, where the far
# register captures soonest, inputs to the pin it reaches last, where the far register launches
# latest. OpenSTA keeps one reference pin per port and clock, so hold at a port is checked
# against the same far register as setup.

namespace eval chj_port_clock {
  variable reference_pin
  variable constraint_file [file join [file dirname [file normalize [info script]]] constraint.sdc]

  # Replay the SDC's port delays, moved from the virtual clock to a reference pin
  proc create_clock {args} {}
  proc set_clock_latency {args} {}
  proc current_design {args} {}
  proc set_input_delay {args} {
    variable reference_pin
    ::set_input_delay {*}[retarget $args $reference_pin(input)]
  }
  proc set_output_delay {args} {
    variable reference_pin
    ::set_output_delay {*}[retarget $args $reference_pin(output)]
  }
  proc retarget {arguments pin} {
    set at [lsearch -exact $arguments -clock]
    if {$at < 0 || [lindex $arguments [expr {$at + 1}]] ne "clk_io"} {
      error "port_clock: a port delay of the SDC is not taken from clk_io: $arguments"
    }
    return [lreplace $arguments $at [expr {$at + 1}] -clock clk -reference_pin $pin -add_delay]
  }

  proc reference_ports {} {
    variable reference_pin
    variable constraint_file
    set early {}
    set late {}
    foreach pin [get_pins -of_objects [all_registers] -filter "is_register_clock == 1"] {
      set min_arrival [get_property $pin arrival_min_rise]
      set max_arrival [get_property $pin arrival_max_rise]
      if {$early eq {} || $min_arrival < $early} {
        set early $min_arrival
        set reference_pin(output) $pin
      }
      if {$late eq {} || $max_arrival > $late} {
        set late $max_arrival
        set reference_pin(input) $pin
      }
    }
    if {$early eq {}} {
      error "port_clock: no register clock pin to reference the ports to"
    }

    ::unset_input_delay -clock clk_io [all_inputs -no_clocks]
    ::unset_output_delay -clock clk_io [all_outputs]
    namespace eval [namespace current] [list source $constraint_file]
    puts [format "port_clock: outputs from %s (%.1f ps), inputs from %s (%.1f ps)" \
      [get_full_name $reference_pin(output)] $early [get_full_name $reference_pin(input)] $late]
  }
}

rename clock_tree_synthesis chj_clock_tree_synthesis
proc clock_tree_synthesis {args} {
  chj_clock_tree_synthesis {*}$args
  unset_propagated_clock [get_clocks clk_io]
  estimate_parasitics -placement
  chj_port_clock::reference_ports
}
