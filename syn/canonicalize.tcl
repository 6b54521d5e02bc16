# units synthesized in runs of their own
# Slang refuses a black box with type parameters, so the units are elaborated
# in full and emptied here. Each is then named after its own module, because
# that is the top module name of its unit run.
set top $::env(DESIGN_NAME)
if {[info exists ::env(FF_BLACKBOX_UNITS)]} {
  set modules [tee -q -s result.string select -list-mod *]
  foreach unit $::env(FF_BLACKBOX_UNITS) {
    set prefix "$unit\$$top."
    set derived {}
    foreach module $modules {
      set instance [string range $module [string length $prefix] end]
      if {[string first $prefix $module] == 0 && [string first . $instance] < 0} {
        lappend derived $module
      }
    }
    if {[llength $derived] != 1} {
      error "$top instantiates $unit [llength $derived] times, a black box needs exactly one instance"
    }
    set derived [lindex $derived 0]
    blackbox $derived
    yosys rename $derived $unit
    chtype -set $unit $top/t:$derived
  }
  hierarchy -top $top
}

# Constant tables arrive as read-only memories. Map them to logic here, so
# that the flow's memory size check applies to writable arrays only.
memory_collect
memory_map {t:$mem_v2} {r:WR_PORTS=0} %i
opt_clean

# Small unpacked arrays arrive as memories with one read port per use. Map
# those up to the flow's size limit to flops here, because the check pass of
# synthesis spends hours on such a memory (a halfband delay line has 58 read
# ports of 1,008 bits). Larger ones belong in a RAM wrapper.
set small_memories 0
set large_memories {}
foreach cell [tee -q -s result.string select -list t:\$mem_v2] {
  set slash [string first / $cell]
  set module [string range $cell 0 [expr {$slash - 1}]]
  set name [string range $cell [expr {$slash + 1}] end]
  set size [rtlil::get_param -uint $module $name SIZE]
  set width [rtlil::get_param -uint $module $name WIDTH]
  if {$size * $width <= $::env(SYNTH_MEMORY_MAX_BITS)} {
    rtlil::set_attr -true $module $name ff_small_memory
    incr small_memories
  } else {
    lappend large_memories "$cell ($size x $width)"
  }
}
if {$small_memories > 0} {
  memory_map a:ff_small_memory
  opt_clean
}

# The flow would refuse these only after the coarse passes, which take most
# of an hour on the whole block, so stop here.
if {[llength $large_memories] > 0} {
  error "register arrays above $::env(SYNTH_MEMORY_MAX_BITS) bits outside a RAM wrapper:\n\
    [join $large_memories \n]"
}

# Keep every module instantiated by the top as its own module, so that cells,
# area and paths are reported per unit. The clock gate and reset wrappers are
# flattened into the top.
foreach module [tee -q -s result.string select -list-mod *] {
  if {[regexp "^\[a-z0-9_\]+\\\$[string map {. \\.} $top]\\.\[^.\]+\$" $module]
      && ![string match {ff_clock_gate$*} $module] && ![string match {ff_reset_sync$*} $module]} {
    setattr -mod -set keep_hierarchy 1 $module
  }
}
