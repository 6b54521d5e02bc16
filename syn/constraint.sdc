# 368.64 MHz
set clk_period 2712.674
set clk_port [get_ports clk_i]

create_clock -name clk_i -period $clk_period $clk_port

# port budgets
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Inputs and outputs of a unit meet registers of its neighbours, so a fifth of
# the period is left outside on either side. The minimum delays stand for the
# fast-corner clock-to-output of the driving register and the hold time of the
# receiving one.
set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_i $inputs
set_input_delay -min 20 -clock clk_i $inputs
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk_i $outputs
set_output_delay -min -10 -clock clk_i $outputs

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
