# Timing constraints of fnp_top: one clock, and separate minimum and maximum
# delays on every other port. Times are in picoseconds, the unit of the PDK's
# libraries.

set clock_period 2780
set clock_port i_clk

# Share of the period that the logic outside spends before and after our ports
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max $input_delay_max $data_inputs
set_input_delay -clock core_clock -min $input_delay_min $data_inputs
set_output_delay -clock core_clock -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock -min $output_delay_min [all_outputs]
