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

# Port delays count from the clock at the registers outside, which a tree
# like ours drives. Synthesis takes the tree into account by itself. In layout
# they count from the arrival of our clock at one of our registers, the one
# that starts the longest path to an output (-reference_pin), so they follow
# the tree at each corner. A virtual clock with one fixed latency left outputs
# 55 ps short of hold at BC, whose tree is shorter. Timed from the clock pin
# instead, the 100 ps hold budget of an input would miss by the full depth of
# the tree.
#
# The register is found from a timing path, because a fan-in walk stops at
# module ports when the layout keeps the units as modules.
proc port_reference_pin { } {
  set clock_pins [all_registers -edge_triggered -clock_pins]
  set register_clocks {}
  foreach pin $clock_pins {
    dict set register_clocks [get_full_name [get_cells -of_objects $pin]] $pin
  }
  set paths [find_timing_paths -from $clock_pins -to [all_outputs] -unconstrained -group_path_count 1]
  foreach path $paths {
    set register [get_full_name [get_cells -of_objects [get_property $path startpoint]]]
    if { [dict exists $register_clocks $register] } {
      return [dict get $register_clocks $register]
    }
  }
  return ""
}

set reference_options {}
if {!$unplaced} {
  set reference_pin [port_reference_pin]
  if {$reference_pin == ""} {
    error "no register drives an output, so the port delays have no reference"
  }
  set reference_options [list -reference_pin $reference_pin]
}

# Port delays, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock {*}$reference_options -max $input_delay_max $data_inputs
set_input_delay -clock core_clock {*}$reference_options -min $input_delay_min $data_inputs
set_output_delay -clock core_clock {*}$reference_options -max $output_delay_max [all_outputs]
set_output_delay -clock core_clock {*}$reference_options -min $output_delay_min [all_outputs]

# Before placement the reset net has no buffer tree yet, so its fan-out to
# every control register would set the worst path and hide the data paths.
# Synthesis sets FNP_UNPLACED and times data pins only. The layout times the
# reset as well, once placement has buffered it.
set reset_inputs [get_ports -quiet $reset_port]
if {$unplaced && [llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
