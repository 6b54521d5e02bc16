# hold repair budget
# The port minimum delays count from the ideal clock edge, while every flop of a
# unit sees the whole insertion delay of its own tree, so each short input path
# needs several hold buffers. The resizer stops at 20 % of the instance count by
# default, which a small unit such as the stream interface passes, so the cap is
# lifted here. Only the cts and global-route repairs read this file.
rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 100
}
