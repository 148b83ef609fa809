# usage: gatesyn tools/synth.tcl OUT TOP SDC THREADS DEFINES SOURCES..
lassign $argv out top sdc threads defines
set sources [lrange $argv 5 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# slow corner, macros last
set libs {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_2048x39.lib
  fakeram7_128x64.lib
} {
  lappend libs $lib_dir/$name
}
set macro_cells {fakeram7_2048x39 fakeram7_128x64}

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} $libs
read_lef [list \
  $lef_dir/asap7_tech_1x_201209.lef \
  $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef \
  $lef_dir/fakeram7_2048x39.lef \
  $lef_dir/fakeram7_128x64.lef]
flow_source $platform/setRC.tcl

# sources, with file lists expanded from the repository root
set files {}
foreach source $sources {
  if {[string match *.f $source]} {
    set list_file [open $source]
    foreach line [split [read $list_file] \n] {
      set line [string trim $line]
      if {$line ne "" && ![string match #* $line] && ![string match //* $line]} {
        lappend files $line
      }
    }
    close $list_file
  } else {
    lappend files $source
  }
}
set define_options {}
foreach define [split [string map {, { }} $defines]] {
  if {$define ne ""} {
    lappend define_options -define $define
  }
}
read_rtl -top $top -ignore_assertions {*}$define_options {*}$files

# units stay apart in the cell names only, logic is optimised across them
set_keep_hierarchy -all -across

# paths between registers get 5% of margin for what layout loses
set_layout_estimate -figures {derate 0.05}
read_sdc $sdc

synthesize -removed $out/removed_registers.txt -stages $out/stages
report_results > $out/results.txt
report_estimate > $out/estimate.txt
report_memories > $out/memories.txt
report_cell_usage -flat > $out/cell_usage.txt
write_netlist -flat -paths $out/$top.v

# cells outside the macros
set standard 0
set macros {}
array set unit_cells {}
array set unit_registers {}
array set is_register {}
foreach cell [all_registers -cells] {
  set is_register([get_full_name $cell]) 1
}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set ref [get_property $cell ref_name]
  if {[lsearch -exact $macro_cells $ref] >= 0} {
    lappend macros "$name $ref"
    continue
  }
  incr standard
  set path [split $name /]
  set units [expr {[llength $path] > 1 ? [lindex $path 0] : "top"}]
  if {[llength $path] > 2} {
    lappend units [lindex $path 0]/[lindex $path 1]
  }
  foreach unit $units {
    incr unit_cells($unit)
    if {![info exists unit_registers($unit)]} {
      set unit_registers($unit) 0
    }
    if {[info exists is_register($name)]} {
      incr unit_registers($unit)
    }
  }
}
set report [open $out/cells.txt w]
puts $report "standard_cells $standard"
puts $report "macros [llength $macros]"
foreach macro [lsort $macros] {
  puts $report "macro $macro"
}
foreach unit [lsort [array names unit_cells]] {
  puts $report "unit $unit $unit_cells($unit) $unit_registers($unit)"
}
close $report

# worst setup slack per clock, then the worst paths
set report [open $out/clocks.txt w]
foreach clock [get_clocks *] {
  set name [get_full_name $clock]
  set registers [llength [all_registers -clock $clock]]
  puts $report "$name [get_property $clock period] $registers"
  report_checks -to $clock -path_count 1 -format end > $out/slack_$name.txt
}
close $report
report_checks -path_count 10 -format end > $out/worst_ends.txt
report_checks -path_count 10 > $out/worst_paths.txt
report_checks -path_count 2000 -format end > $out/ends.txt

# word clock capture, which must stay timed
report_checks -from [get_ports wclk_i] -to [get_clocks bit_clk] -path_count 1 > $out/wclk_capture.txt
report_checks -from [get_ports wclk_i] -to [get_clocks core_clk] -path_count 1 -format end > $out/wclk_core.txt

# paths between the clocks, each under its maximum delay
report_checks -from [get_clocks core_clk] -to [get_clocks bit_clk] -path_count 1 -format end \
  > $out/crossing_core_to_bit.txt
report_checks -from [get_clocks bit_clk] -to [get_clocks core_clk] -path_count 1 -format end \
  > $out/crossing_bit_to_core.txt
report_checks -from [get_cells -hierarchical *write_gray_q*] -to [get_clocks bit_clk] -path_count 1 \
  -format end > $out/crossing_write_pointer.txt

# recovery at the flops, cut until layout buffers the resets
report_checks -to [all_registers -async_pins] -path_count 5 -format end > $out/recovery.txt

# ports that no path times
set report [open $out/untimed_ports.txt w]
foreach port [concat [all_inputs] [all_outputs]] {
  if {[get_property $port slack_max] >= 1e29} {
    puts $report [get_full_name $port]
  }
}
close $report
