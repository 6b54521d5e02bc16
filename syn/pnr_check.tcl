source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(REPORTS_DIR)/signoff.txt
set lines {}
set failed 0

proc fail_check {message} {
  upvar lines lines failed failed
  lappend lines "FAIL $message"
  set failed 1
}

# routing: a signal net with two or more pins must carry wires
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
lappend lines "nets: $signal_nets signal nets, $unrouted unrouted"
if {$signal_nets == 0 || $unrouted != 0} {
  fail_check "routing incomplete"
}

# router DRC, from the last detailed-route summary and its violation report
set log_name $::env(LOG_DIR)/5_2_route.log
if {![file exists $log_name]} {
  fail_check "no detailed-route log"
} else {
  set handle [open $log_name]
  set text [read $handle]
  close $handle
  set counts [regexp -all -inline {Number of violations = ([0-9]+)} $text]
  if {[llength $counts] == 0} {
    fail_check "no violation count in the detailed-route log"
  } else {
    set violations [lindex $counts end]
    lappend lines "router DRC: $violations violations"
    if {$violations != 0} {
      fail_check "router DRC violations"
    }
  }
}

# timing with extracted parasitics at both corners
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  fail_check "no extracted parasitics"
} else {
  read_spef $spef
  set_propagated_clock [all_clocks]
  foreach corner $::env(CORNERS) {
    set setup [sta::worst_slack -max -corner $corner]
    set hold [sta::worst_slack -min -corner $corner]
    lappend lines [format "%s: worst setup slack %.1f ps, worst hold slack %.1f ps" \
      $corner $setup $hold]
    if {$setup < 0 || $hold < 0} {
      fail_check "negative slack at $corner"
    }
    report_checks -path_delay max -corner $corner -group_path_count 3 \
      -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
    report_checks -path_delay min -corner $corner -group_path_count 3 \
      -fields {fanout cap slew} -digits 1 > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
  }
}

# cell area without fillers, taps and decaps
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set area 0.0
set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master isEndCap] || [string match {TAPCELL*} [$master getName]]
      || [string match {DECAP*} [$master getName]]} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  incr cells
}
set die [$block getDieArea]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
lappend lines [format "cells: %d, cell area %.1f um2, die %.1f x %.1f um" $cells $area \
  [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
lappend lines [format "core: %.1f um2, utilization %.1f %%" $core_area \
  [expr {100.0 * $area / $core_area}]]
lappend lines [expr {$failed ? "signoff: FAIL" : "signoff: PASS"}]

set handle [open $report_file w]
puts $handle [join $lines \n]
close $handle
puts [join $lines \n]
