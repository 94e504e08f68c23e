# Port reference clock on the built tree

# Before the tree exists, the port delays of syn/constraint.sdc are taken from the virtual clock
# clk_io, which carries the ideal latency that the core clock carries. Once the tree is built,
# one latency figure no longer fits, because OpenSTA gives a clock one latency for all corners,
# and a figure measured on the slow tree put the outputs' hold check at the fast corner late by
# the difference between the two corners' trees. The far-side register of a port hangs on a tree
# of about this unit's depth, so each port delay is instead referenced to the clock pin of one of
# this unit's registers or macros, whose arrival the timer propagates at each corner: outputs to
# the pin that the tree reaches first, where a far register captures soonest, and inputs to the
# pin that it reaches last, where a far register launches latest. The first pin is picked by its
# earliest arrival over both corners (BC) and the last by its latest (WC).
#
# The pins are picked once, after clock-tree synthesis, and the later stages keep them. OpenSTA
# keeps one reference pin for each port and clock, so the hold checks that the flow repairs take
# the same far register as setup. A far register at the other end of the tree would see up to
# the unit's own skew less hold slack, so the final timing checks hold that way too
# (opposite_hold). Unsetting a port delay that has a reference pin can crash this OpenSTA, so
# only that last check does it, at the end of the run.

namespace eval chj_port_clock {
  variable constraint_file [file join [file dirname [file normalize [info script]]] constraint.sdc]
  variable reference_pin
  variable replay_mode setup_pins

  # Replay the constraint file's port delays, moved from the virtual clock to a reference pin
  proc create_clock {args} {}
  proc set_clock_latency {args} {}
  proc current_design {args} {}
  proc set_input_delay {args} {
    variable reference_pin
    variable replay_mode
    if {$replay_mode eq "setup_pins"} {
      ::set_input_delay {*}[retarget $args $reference_pin(input)]
    } elseif {"-min" in $args} {
      ::set_input_delay {*}[retarget $args $reference_pin(output)]
    }
  }
  proc set_output_delay {args} {
    variable reference_pin
    variable replay_mode
    if {$replay_mode eq "setup_pins"} {
      ::set_output_delay {*}[retarget $args $reference_pin(output)]
    } elseif {"-min" in $args} {
      ::set_output_delay {*}[retarget $args $reference_pin(input)]
    }
  }
  proc retarget {arguments pin} {
    set at [lsearch -exact $arguments -clock]
    if {$at < 0 || [lindex $arguments [expr {$at + 1}]] ne "clk_io"} {
      error "port_clock: a port delay of the constraint file is not taken from clk_io: $arguments"
    }
    return [lreplace $arguments $at [expr {$at + 1}] -clock clk -reference_pin $pin -add_delay]
  }

  # Stop on a constraint that the replay would apply a second time
  foreach command {set_false_path set_multicycle_path set_max_delay set_min_delay set_load
      set_driving_cell set_input_transition create_generated_clock set_clock_uncertainty
      set_clock_groups set_clock_transition group_path set_max_fanout set_max_transition
      set_max_capacitance set_case_analysis set_disable_timing set_propagated_clock} {
    proc $command {args} [list error "port_clock: the constraint file now has $command, which\
      its replay after clock-tree synthesis does not handle"]
  }

  proc pick_pins {} {
    variable reference_pin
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
    puts [format "port_clock: outputs from %s (BC %.1f ps), inputs from %s (WC %.1f ps)" \
      [get_full_name $reference_pin(output)] $early [get_full_name $reference_pin(input)] $late]
  }

  proc replay {mode} {
    variable constraint_file
    variable replay_mode $mode
    namespace eval [namespace current] [list source $constraint_file]
  }

  # Move the port delays onto the built tree
  proc reference_ports {} {
    pick_pins
    ::unset_input_delay -clock clk_io [all_inputs -no_clocks]
    ::unset_output_delay -clock clk_io [all_outputs]
    replay setup_pins
  }

  # Keep only the minimum port delays, with each far register at the other end of the tree
  proc opposite_hold {} {
    pick_pins
    ::unset_input_delay -clock clk [all_inputs -no_clocks]
    ::unset_output_delay -clock clk [all_outputs]
    replay opposite_pins
  }
}
