# Top-level timing from the unit netlists

# Read the WC Liberty files, the macros included
define_corners WC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}

# Read the glue netlist and the netlist of every unit, each newer than every RTL file
set rtl_time [tcl::mathfunc::max {*}[lmap file $::env(VERILOG_FILES) {file mtime $file}]]
set netlists [list $::env(RESULTS_DIR)/1_2_yosys.v]
foreach unit $::env(CHJ_TOP_UNITS) {
  lappend netlists $::env(CHJ_UNITS_HOME)/$unit/results/asap7/$unit/base/1_2_yosys.v
}
foreach netlist $netlists {
  if {![file exists $netlist]} {
    error "sta-top: no netlist $netlist"
  }
  if {[file mtime $netlist] < $rtl_time} {
    error "sta-top: $netlist is older than the RTL"
  }
}

# Find the input-output pin groups of every unit in its own netlist
# Each unit is linked alone as the top, and the input ports among the start points of each output
# group's fan-in are the groups that reach it without a register. The reset is left out, as in
# the constraints below. The reader keeps no module once a design is linked, so each unit netlist
# is read here and again for the block.
set through_groups [dict create]
foreach unit $::env(CHJ_TOP_UNITS) {
  read_verilog $::env(CHJ_UNITS_HOME)/$unit/results/asap7/$unit/base/1_2_yosys.v
  link_design $unit
  set inputs [dict create]
  foreach port [all_inputs] {
    if {[get_full_name $port] eq "rst_n"} {
      continue
    }
    dict set inputs [get_full_name $port] [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
  }
  set outputs [dict create]
  foreach port [all_outputs] {
    dict lappend outputs [regsub {\[[0-9]+\]$} [get_full_name $port] {}] $port
  }
  set pairs {}
  dict for {output ports} $outputs {
    set groups {}
    foreach pin [get_fanin -to $ports -startpoints_only] {
      set name [get_full_name $pin]
      if {[dict exists $inputs $name]} {
        lappend groups [dict get $inputs $name]
      }
    }
    foreach input [lsort -unique $groups] {
      lappend pairs [list $input $output]
    }
  }
  dict set through_groups $unit $pairs
  puts "sta-top: $unit has [llength $pairs] input-output pin groups"
}

# Drop the parameter lists that the reader writes on the black-box instances
# OpenSTA cannot read them. The top overrides no unit parameter, so they hold the defaults
# that the units were synthesized with.
set file [open [lindex $netlists 0]]
set glue [read $file]
close $file
set count [regsub -all {(\n  chj_[a-z0-9_]+) #\(\n(?:    \.[^\n]*\n)*  \) } $glue {\1 } glue]
puts "sta-top: dropped the parameters of $count unit instances"
set file [open $::env(OBJECTS_DIR)/glue.v w]
puts $file $glue
close $file
lset netlists 0 $::env(OBJECTS_DIR)/glue.v

foreach netlist $netlists {
  puts "sta-top: reading $netlist"
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)

# Check that every unit is linked and every leaf cell has a Liberty view
# The linker turns a module that it cannot find into an empty black box, which would time as
# a cut in every path through it.
foreach unit $::env(CHJ_TOP_UNITS) {
  set instance [get_cells -quiet u_[string range $unit 4 end]]
  if {[llength $instance] != 1 || [$instance is_leaf]} {
    error "sta-top: $unit is not linked as a module"
  }
}
set unresolved 0
foreach instance [sta::network_leaf_instances] {
  if {[$instance liberty_cell] eq "NULL"} {
    puts "sta-top: unresolved [get_full_name $instance] ([get_name [$instance cell]])"
    incr unresolved
  }
}
if {$unresolved > 0} {
  error "sta-top: $unresolved unresolved cells"
}
puts "sta-top: linked [sta::network_leaf_instance_count] cells"

# Constrain the block as the unit runs are constrained, the reset left out before placement
read_sdc $::env(SDC_FILE)
set_false_path -from [get_ports rst_n]

# Collect the endpoints of each unit
set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  if {[regexp {^(u_[a-z0-9_]+)/} [get_full_name $pin] -> instance]} {
    dict lappend endpoints $instance $pin
  }
}

# Collect the pins of one port of a unit, a bus or a single bit
proc unit_pins {instance group} {
  set pins {}
  foreach pin [get_pins -quiet $instance/$group*] {
    if {[regexp {^[^/]+/([^[]+)} [get_full_name $pin] -> name] && $name eq $group} {
      lappend pins $pin
    }
  }
  if {[llength $pins] == 0} {
    error "sta-top: no pin group $instance/$group"
  }
  return $pins
}

# Print each path with its slack, start, end and the units that it passes in order
proc path_text {path_end} {
  set path [$path_end path]
  set start [get_full_name [[$path start_path] pin]]
  set names [lmap pin [lreverse [$path pins]] {get_full_name $pin}]
  set names [lrange $names [lsearch -exact $names $start] end]
  set units {}
  foreach name $names {
    set unit [expr {[regexp {^(u_[a-z0-9_]+)/} $name -> instance] ? $instance : "top"}]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return [format "%.1f %s %s %s" [expr {[$path_end slack] * 1e12}] $start [lindex $names end] \
    [join $units ">"]]
}

proc path_lines {section paths} {
  puts "chj-top: $section"
  if {[llength $paths] == 0} {
    puts "chj-top-none: $section"
  }
  foreach path_end $paths {
    puts "chj-top-path: [path_text $path_end]"
  }
}

proc worst_path {section args} {
  path_lines $section [find_timing_paths -path_delay max -corner WC -group_path_count 1 {*}$args]
}

# Collect the start points outside the units in the fan-in of some unit pins
# These are the port registers of the glue, and any port that reaches the pins unregistered.
proc glue_starts {pins} {
  set starts {}
  foreach pin [get_fanin -to $pins -startpoints_only] {
    if {![regexp {^u_[a-z0-9_]+/} [get_full_name $pin]]} {
      lappend starts $pin
    }
  }
  if {[llength $starts] == 0} {
    error "sta-top: no start point in the glue before [get_full_name [lindex $pins 0]]"
  }
  return $starts
}

# Report redirects through the FTQ range checks into the FTQ and into every squash
# The top registers the redirect ports, so these paths start at the port registers.
set redirects [glue_starts [concat [unit_pins u_ftq i_ex_redirect] \
  [unit_pins u_ftq i_pd_redirect]]]
worst_path redirect:u_ftq -from $redirects -to [dict get $endpoints u_ftq]
foreach {instance ports} {
  u_iso_ctrl i_redirect_ex u_pred_pipe {i_redirect_pd i_redirect_ex} u_train i_redirect_ex
  u_dep_pred {i_redirect_pd i_redirect_ex} u_pce {i_redirect_pd i_redirect_ex}
  u_corr {i_redirect_pd i_redirect_ex}
} {
  set unit_ports [get_pins [lmap port $ports {string cat $instance/$port*}]]
  worst_path redirect:$instance -from $redirects -through $unit_ports \
    -to [dict get $endpoints $instance]
}

# Report the repair into the histories and return stacks, which the FTQ sends from registers
foreach instance {u_hist u_ras} {
  worst_path repair:$instance -through [get_pins $instance/i_repair*] \
    -to [dict get $endpoints $instance]
}

# Report the snoop check into the dependence stage
set snoops [glue_starts [unit_pins u_ftq i_snoop]]
worst_path snoop:u_dep_pred -from $snoops -through [get_pins u_ftq/o_snoop_chk*] \
  -through [get_pins u_dep_pred/i_snoop_chk*] -to [dict get $endpoints u_dep_pred]

# Report the worst path through each input-output pin group of every unit
# A group with no constrained path at the top is reported as untimed, or as unconnected where
# not even an unconstrained path passes it.
proc through_line {kind name args} {
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 1 {*}$args]
  if {[llength $paths] > 0} {
    puts "$kind: $name [path_text [lindex $paths 0]]"
  } elseif {[llength [find_timing_paths -path_delay max -corner WC -unconstrained \
      -group_path_count 1 {*}$args]] > 0} {
    puts "$kind: $name untimed"
  } else {
    puts "$kind: $name unconnected"
  }
}

puts "chj-top: through"
dict for {unit pairs} $through_groups {
  set instance u_[string range $unit 4 end]
  puts "chj-top-unit: $instance [llength $pairs]"
  puts "sta-top: timing [llength $pairs] input-output pin groups of $instance"
  foreach pair $pairs {
    lassign $pair input output
    through_line chj-top-through "$instance $input $output" \
      -through [unit_pins $instance $input] -through [unit_pins $instance $output]
  }
}

# Report the repair bypass, the redirect checks and the snoop check in the same table
# The histories take the repair checkpoint into the registers behind o_hist in the cycle that it
# arrives, so that row ends at those registers rather than at the unit output.
set hist_cells [dict create]
foreach pin [get_fanin -to [unit_pins u_hist o_hist] -startpoints_only] {
  dict set hist_cells [get_full_name [get_cells -of_objects $pin]] 1
}
set hist_ends {}
foreach pin [dict get $endpoints u_hist] {
  if {[dict exists $hist_cells [get_full_name [get_cells -of_objects $pin]]]} {
    lappend hist_ends $pin
  }
}
if {[llength $hist_ends] == 0} {
  error "sta-top: no register behind u_hist/o_hist"
}
through_line chj-top-named "repair u_hist i_repair o_hist" \
  -through [unit_pins u_hist i_repair] -to $hist_ends
set redirect_group "u_ftq i_ex_redirect,i_pd_redirect o_redirect_ex,o_redirect_pd"
through_line chj-top-named "redirect $redirect_group" \
  -through [concat [unit_pins u_ftq i_ex_redirect] [unit_pins u_ftq i_pd_redirect]] \
  -through [concat [unit_pins u_ftq o_redirect_ex] [unit_pins u_ftq o_redirect_pd]]
through_line chj-top-named "snoop u_ftq i_snoop o_snoop_chk" \
  -through [unit_pins u_ftq i_snoop] -through [unit_pins u_ftq o_snoop_chk] \
  -through [unit_pins u_dep_pred i_snoop_chk] -to [dict get $endpoints u_dep_pred]

# Report the s1 read data of the predictor macros into the pipeline
foreach {instance ports} {u_btb o_resp u_tage {o_bim_resp o_tage_resp} u_ittage o_resp} {
  set macros {}
  foreach cell [get_cells $instance/*] {
    if {[string match fake* [get_name [$cell cell]]]} {
      lappend macros $cell
    }
  }
  if {[llength $macros] == 0} {
    error "sta-top: no macro in $instance"
  }
  set unit_ports [get_pins [lmap port $ports {string cat $instance/$port*}]]
  worst_path s1:$instance -from $macros -through $unit_ports
}

# Report the worst paths of the block, one per endpoint
path_lines worst [find_timing_paths -path_delay max -corner WC -group_path_count 20 -sort_by_slack \
  -endpoint_path_count 1]

# List every endpoint whose worst setup path has less than 250 ps of slack
path_lines tight [find_timing_paths -path_delay max -corner WC -slack_max 250 \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
puts "chj-top-end"
