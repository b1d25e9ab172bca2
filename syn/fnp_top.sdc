# Timing constraints of fnp_top and of its units

set clock_period 2780
set clock_port i_clk
set reset_port i_rst_n
set unplaced [info exists ::env(FNP_UNPLACED)]

# Share of the period that the logic outside spends before and after our ports
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 100
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min 0

# Clock
#
# Hold keeps a smaller uncertainty than setup, because it compares one edge
# with itself and sees no jitter. The setup figure on hold would pad every
# direct register-to-register path with hold buffers.
create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# Port delays count from the clock at the registers outside, which the same
# balanced tree drives. Synthesis takes the tree into account by itself. In
# layout the ports time against a virtual clock that arrives with about the
# shortest insertion delay of our tree. Timed from the clock pin instead, the
# 100 ps hold budget of an input would miss by the full depth of the tree.
set tree_latency_min 450
if {$unplaced} {
  set port_clock core_clock
} else {
  create_clock -name port_clock -period $clock_period
  set_clock_latency -source $tree_latency_min [get_clocks port_clock]
  set_clock_uncertainty -setup 50 [get_clocks port_clock]
  set_clock_uncertainty -hold 10 [get_clocks port_clock]
  set port_clock port_clock
}

# Port delays, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock $port_clock -max $input_delay_max $data_inputs
set_input_delay -clock $port_clock -min $input_delay_min $data_inputs
set_output_delay -clock $port_clock -max $output_delay_max [all_outputs]
set_output_delay -clock $port_clock -min $output_delay_min [all_outputs]

# Before placement the reset net has no buffer tree yet, so its fan-out to
# every control register would set the worst path and hide the data paths.
# Synthesis sets FNP_UNPLACED and times data pins only. The layout times the
# reset as well, once placement has buffered it.
set reset_inputs [get_ports -quiet $reset_port]
if {$unplaced && [llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
