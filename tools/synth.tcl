# ARGUMENTS
array set arg {
  -top ""
  -filelist ""
  -sdc ""
  -out ""
  -cell_libs ""
  -macro_libs ""
  -dont_use ""
  -units ""
  -memory_max_bits 4096
  -threads 1
  -max_slew ""
  -seed 0
}
if {[llength $argv] % 2 != 0} {
  error "synth.tcl: arguments come in name value pairs: $argv"
}
foreach {name value} $argv {
  if {![info exists arg($name)]} {
    error "synth.tcl: unknown argument $name"
  }
  set arg($name) $value
}
foreach name {-top -filelist -sdc -out -cell_libs -macro_libs -units -max_slew} {
  if {$arg($name) eq ""} {
    error "synth.tcl: $name is missing"
  }
}
set out $arg(-out)
file mkdir $out/paths

# FILE LIST
# Paths in the list count from its own folder, as with -F.
set list_dir [file dirname [file normalize $arg(-filelist)]]
set sources {}
set include_dirs {}
set list_file [open $arg(-filelist) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dir]} {
    lappend include_dirs [file normalize [file join $list_dir $dir]]
  } elseif {[regexp {^[^+-]\S*\.s?v$} $line]} {
    lappend sources [file normalize [file join $list_dir $line]]
  } else {
    error "synth.tcl: cannot read the file list line '$line'"
  }
}
close $list_file

# LIBRARIES
# The standard cells come first, because the first library sets the time unit, and the
# macros (in nanoseconds) come last.
read_liberty {*}$arg(-cell_libs) {*}$arg(-macro_libs)
if {$arg(-dont_use) ne ""} {
  set_dont_use $arg(-dont_use)
}

# SETTINGS
set_thread_count $arg(-threads)
set_memory_limit $arg(-memory_max_bits)

# Registers keep the polarity of the text, so that the netlist can be proved against the RTL.
set_design_rules -same_polarity

# Buffer trees are built into the netlist rather than left to layout, so that the path reports
# time the netlist as it is written.
set_layout_estimate -figures {hand_over 0 pin_trees 4}

# The units stay whole modules, so that every path can be given to its units. A unit is
# given as instance:module.
set unit_instances {}
set unit_modules {}
foreach unit $arg(-units) {
  if {![regexp {^(\w+):(\w+)$} $unit -> instance module]} {
    error "synth.tcl: a unit is instance:module, not '$unit'"
  }
  lappend unit_instances $instance
  if {[lsearch -exact $unit_modules $module] < 0} {
    lappend unit_modules $module
  }
}
set_keep_hierarchy {*}$unit_modules

# DESIGN
set include_args {}
foreach dir $include_dirs {
  lappend include_args -include $dir
}
read_rtl -top $arg(-top) {*}$include_args {*}$sources
read_sdc $arg(-sdc)

# The libraries' slew limit is set on the design, because only a limit there makes synthesis
# buffer the wide nets. Without it they were left to layout, and the netlist timing charged
# their slew to whichever late path a draw of the gate order put behind a weak driver.
set_max_transition $arg(-max_slew) [current_design]

# Build for speed. Under the default goal gatesyn trades every
# path's spare time for area and, while one path misses, aims the whole design at the period
# that path reaches, so paths far from the miss were built to miss as well.
synthesize -seed $arg(-seed) -goal speed
write_netlist $out/$arg(-top).v

# REPORTS
report_results > $out/results.txt
report_estimate -path_count 10 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
report_check_types -max_slew -max_capacitance -violators > $out/design_rule_nets.txt

set clock_file [open $out/clocks.txt w]
foreach clock [all_clocks] {
  puts $clock_file "clock [get_name $clock] period [get_property $clock period]"
}
close $clock_file

set registers_in [all_registers -data_pins]
set registers_out [all_registers -clock_pins]
report_checks -from $registers_out -to $registers_in > $out/paths/reg2reg.txt
report_checks -from [all_inputs] -to $registers_in > $out/paths/in2reg.txt
report_checks -from $registers_out -to [all_outputs] > $out/paths/reg2out.txt
report_checks -from [all_inputs] -to [all_outputs] > $out/paths/in2out.txt

# every endpoint with a negative slack, one line each with its worst startpoint
report_checks -path_count 1000000 -slack_max 0 -format end > $out/paths/failing.txt

# A path belongs to every unit that it starts in, passes or ends in. The unit's own
# registers and macros are startpoints; its logic and capture pins are taken by -through.
set unit_file [open $out/units.txt w]
foreach instance $unit_instances {
  set cells [get_cells $instance/*]
  if {[llength $cells] == 0} {
    error "synth.tcl: no cells under $instance"
  }
  set area 0.0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
  }
  puts $unit_file [format "unit %s cells %d area %.3f" $instance [llength $cells] $area]
  report_checks -from $cells > $out/paths/${instance}_from.txt
  report_checks -through $cells > $out/paths/${instance}_through.txt
}
close $unit_file

# PORTS
# Every port bit is classed as clock, timed, false_path, unread (an input that no cell reads),
# constant (an output that no register or input drives) or untimed. A port that is untimed
# only through an exception is found by taking the exceptions off it and timing it again, so
# this step comes last.
set port_class {}
set suspect_in {}
set suspect_out {}
foreach port [concat [all_inputs] [all_outputs]] {
  set direction [get_property $port direction]
  if {[get_property $port is_clock]} {
    set class clock
  } elseif {[get_property $port slack_max] < 1e29} {
    set class timed
  } elseif {$direction eq "input"} {
    set net [get_nets -quiet -of_objects $port]
    if {[llength $net] == 0 || [get_property [lindex $net 0] fanout] == 0} {
      set class unread
    } else {
      set class untimed
      lappend suspect_in $port
    }
  } elseif {[llength [get_fanin -to $port -startpoints_only]] == 0} {
    set class constant
  } else {
    set class untimed
    lappend suspect_out $port
  }
  lappend port_class [list [get_full_name $port] $direction $class]
}

if {[llength $suspect_in] > 0} {
  unset_path_exceptions -from $suspect_in
}
if {[llength $suspect_out] > 0} {
  unset_path_exceptions -to $suspect_out
}
set excepted {}
foreach port [concat $suspect_in $suspect_out] {
  if {[get_property $port slack_max] < 1e29} {
    lappend excepted [get_full_name $port]
  }
}

set port_file [open $out/ports.txt w]
foreach entry $port_class {
  lassign $entry name direction class
  if {$class eq "untimed" && [lsearch -exact $excepted $name] >= 0} {
    set class false_path
  }
  puts $port_file "port $name $direction $class"
}
puts $port_file "ports [llength $port_class]"
close $port_file
