# hold repair budget
# The port delays count from the virtual neighbour clock, while every flop of a
# unit sees the insertion delay of its own tree, so the short paths at the ports
# need hold buffers by the hundred. The resizer stops at 20 % of the instance
# count by default, which a small unit such as the stream interface passes, so
# the cap is lifted here. Only the cts and global-route repairs read this file.
#
# Both repairs fix hold to 40 ps rather than 0, because detailed routing takes
# some of the margin back: with no margin the stream interface's outputs came
# out 11 ps short at the fast corner, and with 25 ps the result DMA's outputs
# 2.7 ps short.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100 -hold_margin 40
}

# legalization range
# Hold buffers on an input are inserted at its pin on the die edge. Where macros
# line that edge, the nearest free row lies a whole macro height (42 um for a
# fakeram7_256x32) away, past the default search of 100 rows (27 um), so the
# search is widened to 2,000 um across and 400 um up and down, more than the die
# of any unit laid out.
rename detailed_placement detailed_placement_flow

proc detailed_placement {args} {
  if {[lsearch -exact $args -max_displacement] < 0} {
    lappend args -max_displacement {2000 400}
  }
  detailed_placement_flow {*}$args
}
