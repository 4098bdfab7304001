# timing, routing and area of a laid-out unit, run by syn/pnr.sh through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(BNC_STAGE)
if {$stage eq "cts"} {
  load_design 4_cts.odb 4_cts.sdc
  estimate_parasitics -placement
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "unknown stage $stage"
}
set_propagated_clock [all_clocks]

foreach scene {WC BC} {
  puts [format "bnc_setup_slack %s %s %.1f" $stage $scene [sta::worst_slack -scene $scene -max]]
  puts [format "bnc_setup_tns %s %s %.1f" $stage $scene [sta::total_negative_slack -scene $scene -max]]
  puts [format "bnc_hold_slack %s %s %.1f" $stage $scene [sta::worst_slack -scene $scene -min]]
  puts [format "bnc_hold_tns %s %s %.1f" $stage $scene [sta::total_negative_slack -scene $scene -min]]
}
puts [format "bnc_setup_violations %s %d" $stage [sta::endpoint_violation_count max]]
puts [format "bnc_hold_violations %s %d" $stage [sta::endpoint_violation_count min]]

# cells without the physical-only ones (taps, fillers, decaps), and their area
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match "CORE_WELLTAP" $type] || [string match "CORE_SPACER" $type]
      || [string match "ENDCAP*" $type] || [string match "CORE_ANTENNACELL" $type]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "bnc_cells %s %d" $stage $cells]
puts [format "bnc_macros %s %d" $stage $macros]
puts [format "bnc_area %s %.1f" $stage $area]
puts [format "bnc_core_area %s %.1f" $stage $core_area]
puts [format "bnc_utilization %s %.1f" $stage [expr {100.0 * $area / $core_area}]]

# a signal net with two or more pins and no wire is unrouted
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] eq "POWER" || [$net getSigType] eq "GROUND"} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    set wire [$net getWire]
    if {$wire eq "NULL" || $wire eq ""} {
      incr unrouted
    }
  }
  puts [format "bnc_unrouted %s %d" $stage $unrouted]
}

report_checks -path_delay max -scenes WC -digits 1 -format full
report_checks -path_delay min -scenes BC -digits 1 -format full
