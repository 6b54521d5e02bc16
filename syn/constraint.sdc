# 368.64 MHz
set clk_period 2712.674
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# neighbour clock
# A port of a unit meets a register of a neighbouring unit, whose clock arrives
# after that unit's own insertion delay. The ports are timed against a virtual
# clock of the same period whose source latency stands for that delay. The
# latency is given as source latency because a virtual clock loses its network
# latency once the clocks are propagated. Before clock tree synthesis clk_i
# carries the same figure as ideal network latency, so that synthesis sees the
# port budgets below unchanged.
#
# The one figure serves both corners, while a unit's own tree is much shorter
# at the fast corner. Output hold is decided at the fast corner, where a figure
# above the unit's tree must be made up with hold buffers at their fastest,
# and input hold at the slow corner, where a figure below the unit's tree is
# made up with buffers at their slowest. The trees built so far are 152/78 ps
# (slow/fast) in the stream interface, 235/154 ps in the result DMA and
# 352/247 ps in the RE buffer. At 330 ps the outputs of the stream interface
# needed more hold buffers than the unit has cells, and those of the result DMA
# 16,319 on a unit of 16,335 cells, so the figure is set to 150 ps, the
# fast-corner delay of the middle tree.
set neighbour_latency 150.0
create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source $neighbour_latency [get_clocks clk_neighbour]
set_clock_latency $neighbour_latency [get_clocks clk_i]

# port budgets
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# A fifth of the period is left outside the unit on either side. The minimum
# delays stand for the fast-corner clock-to-output of the driving register and
# the hold time of the receiving one.
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_neighbour $inputs
set_input_delay -min 20 -clock clk_neighbour $inputs
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk_neighbour $outputs
set_output_delay -min -10 -clock clk_neighbour $outputs

# The reset reaches thousands of flops and is buffered only in layout. Driven
# by one BUFx2 it would have a slew of tens of nanoseconds after synthesis,
# so it is given the slew of a buffered net instead of a driving cell.
set driven_inputs {}
foreach port $inputs {
  if {[get_name $port] ne "rst_ni"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_input_transition 50 [get_ports rst_ni]
set_load 2.0 $outputs
