set work $::env(OB_WORK)
set cfg $::env(OB_CFG)
set top $::env(OB_TOP)
set platform $::env(PLATFORM_DIR)
set results $work/results/asap7/${top}_$cfg/base
set netlist $results/1_2_yosys.v
if {[info exists ::env(OB_NETLIST)]} {
  set netlist $::env(OB_NETLIST)
}
if {![file exists $netlist]} {
  puts "ERROR: no netlist at $netlist"
  exit 1
}

# LIBRARIES AND DESIGN
# Slow corner, RVT, plus every macro the wrappers can choose.
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*] {
    read_liberty $lib
  }
}
foreach lib [glob $platform/lib/NLDM/fake*.lib] {
  read_liberty $lib
}
# Netlists of parts synthesized on their own, which the main netlist holds
# as black boxes, are read ahead of it and linked into one design.
set part_netlists {}
if {[info exists ::env(OB_PARTS)]} {
  set part_netlists $::env(OB_PARTS)
}
foreach part_netlist $part_netlists {
  if {![file exists $part_netlist]} {
    puts "ERROR: no part netlist at $part_netlist"
    exit 1
  }
  read_verilog $part_netlist
}
read_verilog $netlist
if {[catch {link_design $top} message]} {
  puts "ERROR: $top did not link: $message"
  exit 1
}
read_sdc $::env(SDC_FILE)

# CELL COUNTS
set leaf [dict create]
foreach lib_cell [get_lib_cells */*] {
  dict set leaf [get_name $lib_cell] [get_property $lib_cell area]
}

set units [dict create]
set parts [dict create]
set cells 0
set macros 0
set nested 0
set cell_area 0.0
set macro_area 0.0
set black_boxes 0
foreach inst [get_cells -hierarchical *] {
  set ref [get_property $inst ref_name]
  if {![dict exists $leaf $ref]} {
    # A leaf without a Liberty cell is a module no netlist defined.
    if {![get_property $inst is_hierarchical]} {
      puts "ERROR: [get_full_name $inst] of $ref is a black box"
      incr black_boxes
    }
    continue
  }
  set name [get_full_name $inst]
  if {[string first / $name] >= 0} {
    incr nested
  }
  set unit [lindex [split $name "/."] 0]
  if {![regexp {^u_} $unit]} {
    set unit $top
  }
  if {![dict exists $units $unit]} {
    dict set units $unit [list 0 0]
  }
  lassign [dict get $units $unit] unit_cells unit_macros
  if {[string match fake* $ref]} {
    incr macros
    incr unit_macros
    set macro_area [expr {$macro_area + [dict get $leaf $ref]}]
  } else {
    incr cells
    incr unit_cells
    set cell_area [expr {$cell_area + [dict get $leaf $ref]}]
  }
  dict set units $unit [list $unit_cells $unit_macros]

  set path [split $name "/"]
  if {[llength $path] > 2} {
    set part [join [lrange $path 0 1] /]
  } else {
    set part "$unit (own)"
  }
  if {$unit != $top && [string match fake* $ref] == 0} {
    dict incr parts $part
  }
}

if {$black_boxes > 0} {
  exit 1
}
if {$cells == 0} {
  puts "ERROR: netlist has no standard cells"
  exit 1
}

puts "Module $top, configuration $cfg, netlist $netlist"
foreach part_netlist $part_netlists {
  puts "Part netlist $part_netlist"
}
puts ""
puts [format "%-28s %12s" "standard cells" $cells]
puts [format "%-28s %12s" "macros" $macros]
puts [format "%-28s %12s" "cells including macros" [expr {$cells + $macros}]]
puts [format "%-28s %12.0f" "standard-cell area (um2)" $cell_area]
puts [format "%-28s %12.0f" "macro area (um2)" $macro_area]
puts ""
# Only a hierarchical netlist names the unit of every cell.
if {$nested > 0} {
  puts [format "%-16s %10s %8s" unit cells macros]
  foreach unit [lsort [dict keys $units]] {
    lassign [dict get $units $unit] unit_cells unit_macros
    puts [format "%-16s %10d %8d" $unit $unit_cells $unit_macros]
  }
  puts ""
  puts [format "%-40s %10s" "unit part" cells]
  foreach part [lsort [dict keys $parts]] {
    puts [format "%-40s %10d" $part [dict get $parts $part]]
  }
} else {
  puts "Flat netlist, no per-unit split."
}
puts ""

# SETUP PATHS
# Before placement a reset is one unbuffered net to every flop, so paths
# from the reset ports are left out here and timed after placement.
set reset_ports [get_ports -quiet {rst_n book_rst}]
if {[llength $reset_ports] == 0} {
  puts "ERROR: no reset port on $top"
  exit 1
}
set_false_path -from $reset_ports

# Bits and tiles of one bus are folded, so each row is a distinct path.
puts "Worst setup paths at the slow corner (ps), one per start and end group"
puts [format "%9s %6s  %-60s %s" slack levels startpoint endpoint]
set path_ends [find_timing_paths -path_delay max -group_path_count 5000 \
                 -endpoint_path_count 1 -sort_by_slack]
set seen [dict create]
foreach path_end $path_ends {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set key "[regsub -all {\[[0-9]+\]} $start {[*]}] [regsub -all {\[[0-9]+\]} $end {[*]}]"
  if {[dict exists $seen $key] || [dict size $seen] >= 40} {
    continue
  }
  dict set seen $key 1
  set levels -1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] == "output"} {
      incr levels
    }
  }
  puts [format "%9.1f %6d  %-60s %s" [get_property $path_end slack] $levels $start $end]
}
puts ""

# WORST PATH PER UNIT
# Each unit's row is its worst path ending at a register or macro input
# inside it, and the top row takes the output ports.
set unit_ends [dict create]
foreach pin [all_registers -data_pins] {
  set unit [lindex [split [get_full_name $pin] "/."] 0]
  if {![regexp {^u_} $unit]} {
    set unit $top
  }
  dict lappend unit_ends $unit $pin
}
foreach inst [get_cells -hierarchical *] {
  if {![string match fake* [get_property $inst ref_name]]} {
    continue
  }
  set unit [lindex [split [get_full_name $inst] "/."] 0]
  if {![regexp {^u_} $unit]} {
    set unit $top
  }
  foreach pin [get_pins -of_objects $inst -filter "direction==input"] {
    if {[get_property $pin is_clock] == 0} {
      dict lappend unit_ends $unit $pin
    }
  }
}
foreach port [all_outputs] {
  dict lappend unit_ends $top $port
}
puts "Worst setup path ending in each unit, slow corner (ps)"
puts [format "%-16s %9s %6s  %-60s %s" unit slack levels startpoint endpoint]
foreach unit [lsort [dict keys $unit_ends]] {
  set path_end [lindex [find_timing_paths -path_delay max \
                          -to [dict get $unit_ends $unit] \
                          -group_path_count 1 -endpoint_path_count 1] 0]
  if {$path_end == ""} {
    puts [format "%-16s %9s" $unit "no path"]
    continue
  }
  set levels -1
  foreach point [get_property $path_end points] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr levels
    }
  }
  puts [format "%-16s %9.1f %6d  %-60s %s" $unit [get_property $path_end slack] $levels \
          [get_full_name [get_property $path_end startpoint]] \
          [get_full_name [get_property $path_end endpoint]]]
}
puts ""
report_tns
report_wns
puts ""
report_checks -path_delay max -group_path_count 3 -fields {fanout cap slew} -digits 1
