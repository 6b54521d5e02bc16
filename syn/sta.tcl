set top $::env(FF_TOP)
set report_dir $::env(FF_REPORT_DIR)
set path_count 10

# slow corner only
foreach lib $::env(FF_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(FF_NETLIST) {
  read_verilog $netlist
}

# A module missing at link, or a port that differs between a unit and the
# instance of it, leaves only a warning in OpenSTA, so any message fails here.
sta::redirect_string_begin
set failed [catch {link_design -no_black_boxes $top} linked]
set link_messages [string trim [sta::redirect_string_end]]
if {$failed || $linked != 1 || $link_messages ne ""} {
  puts "ERROR: $top does not link from its netlists"
  puts $link_messages
  exit 1
}
read_sdc $::env(FF_SDC)

# Only data pins are timed here. The reset net has no buffer tree before
# placement, so its recovery and removal checks are left to the layout.
set sta_recovery_removal_checks_enabled 0

set units {}
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    lappend units $cell
  }
}

# In a run of one unit the reset is a port with the transition of a buffered
# net. Linked with the top, it is one net from the reset synchronizer to every
# unit, tens of thousands of pins on one cell. Its driver is given no delay and
# the transition that the constraints give rst_ni, because the layout builds
# its buffer tree.
set reset_transition 50
set reset_drivers {}
foreach cell $units {
  foreach pin [get_pins -quiet [get_full_name $cell]/rst_ni] {
    foreach driver [get_pins -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
      if {![get_property [get_cells -of_objects $driver] is_hierarchical]
          && [lsearch -exact $reset_drivers $driver] < 0} {
        lappend reset_drivers $driver
      }
    }
  }
}
foreach driver $reset_drivers {
  set inputs [get_pins -of_objects [get_cells -of_objects $driver] -filter "direction == input"]
  set_assigned_delay -cell -from $inputs -to $driver 0
  set_assigned_transition $reset_transition $driver
}

# one path group per first-level instance, flops of the top itself in their own
set unit_cells [dict create]
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? $top : [string range $name 0 [expr {$slash - 1}]]}]
  dict lappend unit_cells $unit $cell
}
if {[dict size $unit_cells] == 0} {
  puts "ERROR: $top has no registers, so there is nothing to time"
  exit 1
}
foreach unit [dict keys $unit_cells] {
  group_path -name $unit -to [dict get $unit_cells $unit]
}
group_path -name outputs -to [all_outputs]
set groups [concat [lsort [dict keys $unit_cells]] outputs]

proc path_line {kind group path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return [format "%s %s %.1f %s %s" $kind $group [get_property $path slack] $start $end]
}

# The report script reads these lines, one record per line, and refuses any
# other form. Names hold no spaces because the netlist escapes them.
set lines {}
lappend lines "top $top"
lappend lines [format "wns setup %.1f" [sta::worst_slack -max]]
lappend lines [format "wns hold %.1f" [sta::worst_slack -min]]
lappend lines [format "tns setup %.1f" [sta::total_negative_slack -max]]

# worst setup paths and the worst hold path of every group
foreach group $groups {
  foreach delay {max min} kind {setup hold} count [list $path_count 1] {
    set paths [find_timing_paths -path_group $group -path_delay $delay \
      -group_path_count $count -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      lappend lines "none $kind $group"
    }
    foreach path $paths {
      lappend lines [path_line $kind $group $path]
    }
  }
}

# paths through the ports of first-level instances
set boundary {}
foreach cell $units {
  lappend lines "unit [get_full_name $cell] [get_property $cell ref_name]"
  lappend boundary {*}[get_pins -of_objects $cell]
}
foreach driver $reset_drivers {
  lappend lines "reset [get_full_name $driver]"
}
if {[llength $boundary] > 0} {
  foreach delay {max min} kind {setup hold} count [list $path_count 1] {
    set paths [find_timing_paths -through $boundary -path_delay $delay \
      -group_path_count $count -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      lappend lines "none $kind crossing"
    }
    foreach path $paths {
      lappend lines [path_line crossing $kind $path]
    }
  }
}
lappend lines "end"

set handle [open $report_dir/paths.tmp w]
puts $handle [join $lines \n]
close $handle
file rename -force $report_dir/paths.tmp $report_dir/paths.txt

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/setup.rpt
report_checks -path_delay min -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/hold.rpt

exit 0
