# timing of a synthesized unit before placement, run by syn/synth.sh through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc


proc path_start { path_end } {
  # the path starts at the clock port, so name the first pin after it, and
  # the output pin rather than the clock pin of a black box
  set pins [lreverse [[$path_end path] pins]]
  set index 0
  while {[get_full_name [lindex $pins $index]] eq "i_clk"} {
    incr index
  }
  if {[string match */i_clk [get_full_name [lindex $pins $index]]] && $index + 1 < [llength $pins]} {
    incr index
  }
  set name [get_full_name [lindex $pins $index]]
  if {[regexp {(^|/)_[0-9]+_/CLK$} $name] && $index + 1 < [llength $pins]} {
    set net [get_nets -quiet -of_objects [lindex $pins [expr {$index + 1}]]]
    if {[llength $net] == 1} {
      set name "net:[get_full_name $net]"
    }
  }
  return $name
}

proc report_paths { stage count } {
  set paths [find_timing_paths -path_delay max -scenes WC -group_path_count $count \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $paths {
    set end [get_full_name [$path_end pin]]
    puts "bnc_path $stage [sta::format_time [$path_end slack] 1] [path_start $path_end] $end"
  }
}

# the black boxes of a shell, as cells written by syn/blackbox_abstract.py, at
# any level of a hierarchical shell
set boxes [get_cells -hierarchical -quiet -filter "ref_name =~ *_abstract*" *]
puts "bnc_abstracts [llength $boxes]"

proc report_box_paths { stage count } {
  global boxes
  if {[llength $boxes] == 0} {
    return
  }
  foreach {direction option} {from -from to -to} {
    set paths [find_timing_paths -path_delay max -scenes WC $option $boxes -group_path_count $count \
      -endpoint_path_count 1 -sort_by_slack]
    foreach path_end $paths {
      set end [get_full_name [$path_end pin]]
      puts "bnc_box_path $stage $direction [sta::format_time [$path_end slack] 1] [path_start $path_end] $end"
    }
  }
}

# every endpoint below the margin, grouped by its start and end with the bit
# indices dropped, worst slack and count
proc report_groups { stage margin } {
  set paths [find_timing_paths -path_delay max -scenes WC -group_path_count 200000 \
    -endpoint_path_count 1 -slack_max $margin -sort_by_slack]
  set keys {}
  foreach path_end $paths {
    set start [regsub -all {\[[0-9]+\]} [path_start $path_end] {[*]}]
    set end [regsub -all {\[[0-9]+\]} [get_full_name [$path_end pin]] {[*]}]
    set key "$start $end"
    if {![info exists count($key)]} {
      set worst($key) [$path_end slack]
      set count($key) 0
      lappend keys $key
    }
    incr count($key)
  }
  foreach key $keys {
    puts "bnc_group $stage [sta::format_time $worst($key) 1] $count($key) $key"
  }
}

proc report_stage { stage } {
  puts [format "bnc_setup_slack %s %.1f" $stage [sta::worst_slack -scene WC -max]]
  puts [format "bnc_setup_tns %s %.1f" $stage [sta::total_negative_slack -scene WC -max]]
  puts [format "bnc_setup_violations %s %d" $stage [sta::endpoint_violation_count max]]
  puts [format "bnc_hold_slack %s %.1f" $stage [sta::worst_slack -scene BC -min]]
  report_paths $stage 40
  report_box_paths $stage 10
}

# Paths from an input other than the reset to an output would chain units
# within one cycle. They are counted, listed and fail the run. A part of a unit
# has its ports inside the unit, where such paths are allowed.
if {[string match *asap7_part.sdc $::env(SDC_FILE)]} {
  puts "bnc_feedthrough part"
} else {
set through_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set through [find_timing_paths -path_delay max -from $through_inputs -to [all_outputs] \
  -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
puts "bnc_feedthrough [llength $through]"
foreach path_end $through {
  puts "bnc_feedthrough_path [path_start $path_end] [get_full_name [$path_end pin]]"
}
}

report_stage netlist

# buffer the ports and the high-fanout nets, the reset among them, as the
# placement steps of the flow do
buffer_ports
repair_design -pre_placement
report_stage buffered

# The flow repairs setup after placement by sizing, buffering and cloning, so
# the same repair without wires gives the figure that layout starts from.
repair_timing -setup -skip_pin_swap
report_stage repaired
report_groups repaired 200
report_checks -path_delay max -scenes WC -digits 1 -format full
