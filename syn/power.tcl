set top $::env(FF_TOP)

foreach lib $::env(FF_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(FF_NETLIST) {
  read_verilog $netlist
}

# A unit netlist that lacks a port or a module leaves only a warning in
# OpenSTA, so any message of the link fails the run.
sta::redirect_string_begin
set failed [catch {link_design -no_black_boxes $top} linked]
set link_messages [string trim [sta::redirect_string_end]]
if {$failed || $linked != 1 || $link_messages ne ""} {
  puts "ERROR: $top does not link from its netlists"
  puts $link_messages
  exit 1
}
read_sdc $::env(FF_SDC)

# Each scenario replaces the activity of the same pins, so one session reads
# the netlists once and reports every scenario.
foreach saif $::env(FF_SAIF) records $::env(FF_POWER_RECORDS) {
  # The message of read_saif holds the count of pins it found by name, which
  # the report compares with the count the mapping wrote.
  sta::redirect_string_begin
  set failed [catch {read_saif -scope $::env(FF_SAIF_SCOPE) $saif} message]
  set saif_messages [string trim [sta::redirect_string_end]]
  if {$failed} {
    puts "ERROR: read_saif $saif failed: $message"
    puts $saif_messages
    exit 1
  }

  sta::redirect_string_begin
  report_activity_annotation
  set annotation [string trim [sta::redirect_string_end]]

  # The report script reads these lines and refuses any other form.
  set lines {}
  lappend lines "top $top"
  foreach line [split $saif_messages \n] {
    lappend lines "saif $line"
  }
  foreach line [split $annotation \n] {
    lappend lines "annotation $line"
  }

  # Activity of every clock gate output, and of one clock pin it drives, to
  # show that the gated clock reaches the flops.
  foreach pin [get_pins -quiet -hierarchical */GCLK] {
    set activity [get_property $pin activity]
    set loads [sta::net_load_pins [get_nets -of_objects $pin]]
    if {[llength $loads] == 0} {
      set load_activity {0 0 none}
    } else {
      set load_activity [get_property [lindex $loads 0] activity]
    }
    lappend lines "gate [get_full_name $pin] [lrange $activity 0 2] [lrange $load_activity 0 2]"
  }

  sta::redirect_string_begin
  report_power -format json -digits 6
  set design [sta::redirect_string_end]
  sta::redirect_string_begin
  report_power -instances [get_cells *] -format json -digits 6
  set instances [sta::redirect_string_end]

  set handle [open $records.tmp w]
  puts $handle [join $lines \n]
  puts $handle "design"
  puts $handle [string trim $design]
  puts $handle "instances"
  puts $handle [string trim $instances]
  puts $handle "end"
  close $handle
  file rename -force $records.tmp $records
}

exit 0
