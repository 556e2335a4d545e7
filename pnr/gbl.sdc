# Gable-ECMP layout constraints for one unit top, in ps as the ASAP7 libraries

set clock_period 3000.0

# Port budgets
#
# As in synthesis, a port meets a register of the neighbouring unit across a
# short wire, so a fifth of the period goes to that register and the wire. The
# minimum input delay sits just under the fastest clock-to-output of an ASAP7
# flip-flop at the fast corner, and the minimum output delay of -20 ps asks
# outputs to hold past the edge by the receiver's hold time plus some skew.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 30.0
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20.0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The port delays count from a virtual clock of the same period, which stands
# for the neighbouring units' registers. Where the router can, it gives this
# clock the arrival of the clock tree at our registers, as a neighbour on the
# same tree would see, so the ports are not timed against an ideal edge.
create_clock -name clk_ports -period $clock_period

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk_ports $data_inputs
set_input_delay -min $input_delay_min -clock clk_ports $data_inputs
set_output_delay -max $output_delay_max -clock clk_ports [all_outputs]
set_output_delay -min $output_delay_min -clock clk_ports [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# The reset input is timed like any other, so the recovery and removal checks
# of every register hold once the flow has buffered the reset tree.
