source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "figures: no extracted parasitics at $spef"
  exit 1
}
read_spef $spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/bmcr_figures.txt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# cells by class
array set count {}
array set area {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isBlock]} {
    set class macro
  } elseif {[lsearch -exact {CORE_SPACER CORE_WELLTAP} $type] >= 0 || [$master isEndCap]} {
    set class physical
  } elseif {[lsearch -exact {CORE_TIEHIGH CORE_TIELOW} $type] >= 0} {
    set class tie
  } else {
    set class logic
  }
  if {![info exists count($class)]} {
    set count($class) 0
    set area($class) 0.0
  }
  incr count($class)
  set area($class) [expr {$area($class) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
foreach class {logic tie macro physical} {
  if {![info exists count($class)]} {
    set count($class) 0
    set area($class) 0.0
  }
  puts $out [format "cells %s %d %.1f" $class $count($class) $area($class)]
}
set core [$block getCoreArea]
puts $out [format "core_area %.1f" \
  [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]

# nets with two or more terminals and no wire
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $out "nets $signal_nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts $out "unrouted_net $name"
}

# worst setup and hold slack per corner and clock
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set ends [find_timing_paths -path_delay $delay -corner $corner_name -to $clock \
        -group_path_count 1 -sort_by_slack]
      if {[llength $ends] == 0} {
        puts $out "slack $check $corner_name $clock_name none"
        continue
      }
      set end [lindex $ends 0]
      puts $out [format "slack %s %s %s %.1f %s -> %s" $check $corner_name $clock_name \
        [get_property $end slack] \
        [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
}

# paths between the clocks, each bounded by its maximum delay
set crossings [list \
  core_to_bit [get_clocks core_clk] [get_clocks bit_clk] \
  bit_to_core [get_clocks bit_clk] [get_clocks core_clk] \
  write_pointer [get_cells -hierarchical *write_gray_q*] [get_clocks bit_clk]]
foreach corner [sta::corners] {
  set corner_name [$corner name]
  foreach {kind from to} $crossings {
    set ends [find_timing_paths -path_delay max -corner $corner_name -from $from -to $to \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts $out "crossing $kind $corner_name none"
      continue
    }
    set end [lindex $ends 0]
    puts $out [format "crossing %s %s %.1f %s -> %s" $kind $corner_name \
      [get_property $end slack] \
      [get_full_name [get_property $end startpoint]] \
      [get_full_name [get_property $end endpoint]]]
  }
}
close $out
