# gatesyn synthesis script

# Take the settings from the command line
# Words come in pairs, such as "-lib FILE". Repeated names add up.
set settings [dict create top {} list {} include {} lib {} lef {} rc {} dont_use {} sdc {} \
  out {} threads 1 reset {} unit {} param {} blackbox {} paths 5 effort medium goal speed]
set single {top list sdc out threads reset rc paths effort goal}
# Settings of the hierarchy and the limits
dict set settings keep {}
dict set settings hierarchy in_place
dict set settings figures {}
dict set settings max_fanout {}
dict set settings max_transition {}
lappend single hierarchy max_fanout max_transition
if {[llength $argv] % 2 != 0} {
  error "synth.tcl: settings come in pairs of name and value: $argv"
}
foreach {name value} $argv {
  set key [string trimleft $name -]
  if {![dict exists $settings $key]} {
    error "synth.tcl: unknown setting $name"
  }
  if {$key in $single} {
    dict set settings $key $value
  } else {
    dict lappend settings $key {*}$value
  }
}
foreach key {top list sdc out} {
  if {[dict get $settings $key] eq {}} {
    error "synth.tcl: -$key is missing"
  }
}
set out [dict get $settings out]
set top [dict get $settings top]
set started [clock seconds]

proc progress {text} {
  puts "synth: $text"
  flush stdout
}

# Read the file list
# Comments and blank lines are dropped, and every other word is a source file.
proc read_file_list {path} {
  set channel [open $path r]
  set sources {}
  while {[gets $channel line] >= 0} {
    regsub {//.*$} $line {} line
    foreach word $line {
      if {![file isfile $word]} {
        close $channel
        error "synth.tcl: $path names $word, which is missing"
      }
      lappend sources $word
    }
  }
  close $channel
  return $sources
}

# Read the libraries
# The first library sets the units, so the cells come before the macros.
set_thread_count [dict get $settings threads]
foreach library [dict get $settings lib] {
  read_liberty $library
}
if {[dict get $settings dont_use] ne {}} {
  set_dont_use [dict get $settings dont_use]
}
if {[dict get $settings lef] ne {}} {
  read_lef [dict get $settings lef]
}
if {[dict get $settings rc] ne {}} {
  flow_source [dict get $settings rc]
}

# Set the figures of the layout estimate
if {[dict get $settings figures] ne {}} {
  set_layout_estimate -figures [dict get $settings figures]
}

# Read the design
set sources [read_file_list [dict get $settings list]]
set rtl_options [list -top $top]
foreach folder [dict get $settings include] {
  lappend rtl_options -include $folder
}
foreach parameter [dict get $settings param] {
  lappend rtl_options -parameter $parameter
}
foreach module [dict get $settings blackbox] {
  lappend rtl_options -blackbox $module
}
progress "reading [llength $sources] sources of $top"
read_rtl {*}$rtl_options $sources

# Keep the hierarchy
# Modules named by -keep keep the ports of the source, and every other module is flattened into
# them. Under in_place each place is built where it stands with the timing of the whole design,
# and under ports each module is built once. Without such names every module is kept for the
# report by module, but logic is optimized across the borders.
set keep [lsort -unique [dict get $settings keep]]
set hierarchy [dict get $settings hierarchy]
if {$hierarchy ni {ports in_place}} {
  error "synth.tcl: -hierarchy is ports or in_place, not $hierarchy"
}
if {$keep ne {}} {
  progress "keeping the ports of [llength $keep] modules ($hierarchy): $keep"
  set_keep_hierarchy -$hierarchy {*}$keep
} else {
  set_keep_hierarchy -all -across
}
set_design_rules -same_polarity
if {[dict get $settings reset] ne {}} {
  set_reset_inputs [dict get $settings reset]
}
read_sdc [dict get $settings sdc]

# Limit fan-out and slew on the whole design
# The timing report does no repair, so the netlist carries its own buffer trees.
if {[dict get $settings max_fanout] ne {}} {
  set_max_fanout [dict get $settings max_fanout] [current_design]
}
if {[dict get $settings max_transition] ne {}} {
  set_max_transition [dict get $settings max_transition] [current_design]
}
link_design

# Find the instances of each unit
# A unit is named as name=module. Modules built with other parameters end in __hash.
set units {}
foreach entry [dict get $settings unit] {
  lassign [split $entry =] name module
  set instances {}
  foreach cell [get_cells -hierarchical -filter "is_hierarchical == true" *] {
    set reference [get_property $cell ref_name]
    if {$reference eq $module || [string match "${module}__*" $reference]} {
      lappend instances [get_full_name $cell]
    }
  }
  if {$instances eq {}} {
    error "synth.tcl: unit $name has no instance of $module"
  }
  dict set units $name [dict create module $module instances $instances]
  progress "unit $name: [llength $instances] instances of $module"
}

# Synthesize
progress "synthesizing $top at [dict get $settings effort] effort for [dict get $settings goal]"
synthesize -effort [dict get $settings effort] -goal [dict get $settings goal]
write_netlist $out/$top.v
progress "netlist written to $out/$top.v"

# Write the reports of the whole design
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/area.rpt
report_memories > $out/memories.rpt
report_checks -as_given -path_count [dict get $settings paths] > $out/timing.rpt
report_checks -as_given -path_count 1000 -format end > $out/endpoints.rpt
report_check_types > $out/design_rules.rpt

# Report the reset recovery paths apart
# The reset nets get their buffers in layout, so these times are not judged here.
report_checks -as_given -to [all_registers -async_pins] -path_count 1 > $out/recovery.rpt

# Read the worst path of a report
# The cells of a path are its lines with an arc, less the one of the launching register or port.
proc path_summary {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set summary [dict create slack none start - end - levels 0]
  set arcs 0
  foreach line [split $text \n] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      if {[dict get $summary end] ne "-"} {
        break
      }
      dict set summary end $end
      dict set summary slack $slack
    } elseif {[regexp {^Startpoint ([^,\s]+)} $line -> start]} {
      dict set summary start $start
    } elseif {[string match "* -> *" $line]} {
      incr arcs
    }
  }
  dict set summary levels [expr {max(0, $arcs - 1)}]
  return $summary
}

# Collect the timed ends inside some instances
# These are the data pins of registers and the input pins of macros.
set ends [all_registers -data_pins]
foreach cell [get_cells -filter "is_memory == true" *] {
  lappend ends {*}[get_pins -of_objects $cell -filter "direction == input"]
}
set macros [llength [get_cells -filter "is_memory == true" *]]

set named_ends {}
foreach pin $ends {
  lappend named_ends [get_full_name $pin] $pin
}

# Share the ends out to the units
# An end belongs to every unit instance whose name, followed by the separator, begins its name.
proc ends_by_unit {named_ends units} {
  set owners [dict create]
  dict for {name unit} $units {
    foreach instance [dict get $unit instances] {
      dict lappend owners $instance $name
    }
  }
  set found [dict create]
  dict for {name unit} $units {
    dict set found $name {}
  }
  foreach {full pin} $named_ends {
    set start 0
    while {[set slash [string first / $full $start]] >= 0} {
      set prefix [string range $full 0 [expr {$slash - 1}]]
      if {[dict exists $owners $prefix]} {
        foreach name [dict get $owners $prefix] {
          dict lappend found $name $pin
        }
      }
      set start [expr {$slash + 1}]
    }
  }
  return $found
}

# Read the cell report by module
# Each section counts the module's own cells and lists its submodules, so the cells below an
# instance add up from the leaves.
proc read_cell_report {path} {
  set channel [open $path r]
  set modules [dict create]
  set module {}
  set in_submodules 0
  while {[gets $channel line] >= 0} {
    if {[regexp {^=== (.+) ===$} $line -> module]} {
      set in_submodules 0
      if {$module eq "design hierarchy"} {
        set module {}
      } else {
        dict set modules $module [dict create cells 0 area 0.0 submodules {}]
      }
    } elseif {$module eq {}} {
      continue
    } elseif {[regexp {^\s+(\d+)\s+([0-9.]+) cells$} $line -> cells area]} {
      dict set modules $module cells $cells
      dict set modules $module area $area
    } elseif {[regexp {^\s+\d+\s+- submodules$} $line]} {
      set in_submodules 1
    } elseif {$in_submodules && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count name]} {
      set submodules [dict get $modules $module submodules]
      lappend submodules $name $count
      dict set modules $module submodules $submodules
    } elseif {[string trim $line] eq {}} {
      set in_submodules 0
    }
  }
  close $channel
  return $modules
}

proc module_total {modules module key} {
  set total [dict get $modules $module $key]
  foreach {name count} [dict get $modules $module submodules] {
    set total [expr {$total + $count * [module_total $modules $name $key]}]
  }
  return $total
}

# Count the places of every module below the top
proc module_places {modules module count places_name} {
  upvar $places_name places
  dict incr places $module $count
  foreach {name number} [dict get $modules $module submodules] {
    module_places $modules $name [expr {$count * $number}] places
  }
}

set modules [read_cell_report $out/area.rpt]
set places [dict create]
module_places $modules $top 1 places

# Add up the cells and area of the places of one source module
# Variants of a module carry a suffix after __ or $.
proc unit_total {modules places module key} {
  set total 0
  dict for {name count} $places {
    regsub {(__|\$).*$} $name {} base
    if {$base eq $module} {
      set total [expr {$total + $count * [module_total $modules $name $key]}]
    }
  }
  return $total
}

# Report the worst paths of each unit
set unit_ends [ends_by_unit $named_ends $units]
set summary [open $out/units.rpt w]
puts $summary [format "%-10s %-14s %5s %8s %9s %8s %9s %6s  %s" unit module insts cells area \
  ends slack levels "worst path"]
dict for {name unit} $units {
  set pins [dict get $unit_ends $name]
  set report $out/paths_$name.rpt
  if {$pins eq {}} {
    set worst [dict create slack none start - end - levels 0]
    set channel [open $report w]
    puts $channel "No timed end in unit $name"
    close $channel
  } else {
    report_checks -as_given -to $pins -path_count [dict get $settings paths] > $report
    set worst [path_summary $report]
  }
  set module [dict get $unit module]
  puts $summary [format "%-10s %-14s %5d %8d %9.1f %8d %9s %6d  %s -> %s" $name $module \
    [llength [dict get $unit instances]] [unit_total $modules $places $module cells] \
    [unit_total $modules $places $module area] [llength $pins] [dict get $worst slack] \
    [dict get $worst levels] [dict get $worst start] [dict get $worst end]]
}
close $summary

# Group the failing ends by register
# Indexes are folded, so that one line stands for a whole bus in every place of its module.
set groups [dict create]
set group_pins [dict create]
foreach {name pin} $named_ends {
  set slack [get_property $pin slack_max]
  if {$slack >= 0} {
    continue
  }
  regsub -all {\[[0-9]+\]} $name {[*]} key
  regsub {\$_[A-Z0-9_]+_/} $key {/} key
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] count worst_in_group
    dict set groups $key [list [incr count] [expr {min($worst_in_group, $slack)}]]
  } else {
    dict set groups $key [list 1 $slack]
  }
  dict lappend group_pins $key $pin
}
set rows {}
dict for {key value} $groups {
  lappend rows [list {*}$value $key]
}
set channel [open $out/violations.rpt w]
puts $channel [format "%9s %7s  %s" slack ends "register or pin"]
foreach row [lsort -real -index 1 $rows] {
  lassign $row count slack key
  puts $channel [format "%9.1f %7d  %s" $slack $count $key]
}
close $channel

# Show the worst path into each group
set channel [open $out/violation_paths.rpt w]
close $channel
foreach row [lsort -real -index 1 $rows] {
  report_checks -as_given -to [dict get $group_pins [lindex $row 2]] -path_count 1 \
    >> $out/violation_paths.rpt
}

# Report the whole run
set worst [worst_slack -max -as_given]
set channel [open $out/summary.rpt w]
puts $channel "top $top"
puts $channel "cells [llength [get_cells *]]"
puts $channel "macros $macros"
puts $channel [format "worst setup slack %.1f" $worst]
puts $channel [format "total negative slack %.1f" [total_negative_slack -max -as_given]]
close $channel
progress [format "worst setup slack %.1f ps, %d macros, %d s" $worst $macros \
  [expr {[clock seconds] - $started}]]
