# Timing constraints of fnp_top, of each unit laid out alone and of the top's
# own cells (FNP_UNIT names the unit, fnp_top_glue the top's cells)

set clock_period 2780
set clock_port i_clk
set reset_port i_rst_n
set unplaced [info exists ::env(FNP_UNPLACED)]
set design fnp_top
if {[info exists ::env(FNP_UNIT)] && $::env(FNP_UNIT) != ""} {
  set design $::env(FNP_UNIT)
}

# Clock
#
# Hold keeps a smaller uncertainty than setup, because it compares one edge
# with itself and sees no jitter. The setup figure on hold would pad every
# direct register-to-register path with hold buffers.
set clock_ports [get_ports -quiet $clock_port]
if {[llength $clock_ports] > 0} {
  create_clock -name core_clock -period $clock_period $clock_ports
} else {
  create_clock -name core_clock -period $clock_period
}
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# Port budgets
#
# Each maximum delay is the share of the period that is spent outside the
# design, as a fraction. The top's ports leave 0.2 of the period to the SoC
# on each side. A unit port that is wired straight to a top port keeps the
# top's budget.
#
# Between two units the driver must have its output ready by 0.35 of the
# period (output delay 0.65) and the receiver sees it at 0.40 (input delay
# 0.40), which leaves 0.05 of the period for the wire between the two units
# and the skew between their clock trees. The worst unit paths in synthesis
# were 736 ps from a register to an output (the unified memory's fetch block,
# out of the macros) and 1,456 ps from an input to a register (the engine's
# control word), both inside these shares.
#
# Some signals do not fit the default and have budgets of their own:
#
# - The APB strobes reach the abort, control-clear, precision-write and
#   tail-write outputs of the register block through logic, and from there
#   the sequencer turns the abort into its own abort and request valids
#   through logic again. The DMA, the accumulation memory and the vector
#   unit then drop their readies, valids and credits on the same abort, again
#   through logic. This chain crosses four units in one cycle, so each step
#   gets a share sized to its synthesized delay with about half again as
#   margin: the register block is done by 0.33 (237 ps of its own logic),
#   the sequencer by 0.43 (116 ps), and the DMA, accumulation memory and
#   vector unit by 0.56 (at most 193 ps). Each receiver sees the step before
#   it 0.02 of the period later. The sequencer's two block-fetch valids pass
#   the abort through about 180 ps of logic and port buffers once laid out,
#   so they are given until 0.45 and the unified memory takes them at 0.47,
#   where its own logic has ample room.
# - The accumulation memory's quiet flag follows its input valid through
#   207 ps of logic, so it is given until 0.52.
# - The ring registers and the enable of the register block come straight
#   from flops and must be ready by 0.15, because the sequencer's fetch logic
#   needs 1,855 ps from the ring head to its pending flags.
# - The sequencer's abort-done and stopped flags come straight from flops
#   and must be ready by 0.20, because the register block turns them into
#   its control-clear output through logic.
# - The synchronous reset leaves the top's port at 0.20 and is given 0.05 to
#   reach each unit.
#
# Minimum delays share hold between the two sides of a cut in the same way.
# Every unit holds its outputs to other units until 0.01 of the period after
# the clock (output delay -0.01), and every receiver assumes its inputs from
# other units may change from 0.005 on (input delay 0.005). The 0.005 left
# between the two covers the skew between the units' reference registers
# once the top's tree balances them. With both minimum delays at 0 the
# driver's clock-to-output time was thrown away at the cut, and a receiver
# whose capturing registers sit late on its own tree had to pad every input
# path by that lateness. A register straight to an output already holds for
# about 34 ps at BC, so the promise costs a driver little.
#
# The SoC has given no hold budget for the top's ports, so a port wired to
# the top keeps 0 on both sides and hold is checked in full inside the unit.
# The top's own cells have no register and pass the driver's promise on
# unchanged, so their inputs take the driver's 0.01 and their outputs give
# 0.01 again.
set top_input 0.20
set top_output 0.20
set unit_input 0.40
set unit_output 0.65
set unit_hold_output 0.01
set unit_hold_input 0.005

set apb_ports {i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot o_prdata o_pready o_pslverr o_irq}
set axi_ports {o_aw* i_awready o_w* i_wready i_b* o_bready o_ar* i_arready i_r* o_rready}

# Budgets by design: a list of port patterns and the fraction of each
set port_budgets [dict create \
  fnp_top [list * $top_input] \
  fnp_csr [list \
    $apb_ports $top_input \
    {o_abort_set o_ctrl_clear o_prec_write o_tail_write} 0.67 \
    {o_ring_base o_ring_size o_ring_head o_enable} 0.85 \
    {i_abort_done i_stopped} 0.25] \
  fnp_cmd [list \
    {i_abort_set i_ctrl_clear i_prec_write i_tail_write} 0.35 \
    {i_ring_base i_ring_size i_ring_head i_enable} 0.20 \
    {o_abort_done o_stopped} 0.80 \
    {o_abort o_load_valid o_store_valid o_fetch_valid o_vpu_valid} 0.57 \
    {o_fetch_a_valid o_fetch_b_valid} 0.55 \
    {i_load_ready i_store_ready i_fetch_ready i_fetch_data_valid i_vpu_ready i_wb_credit i_nan} 0.58 \
    {i_datapath_quiet} 0.62] \
  fnp_dma [list \
    $axi_ports $top_input \
    {i_abort i_load_valid i_store_valid i_fetch_valid} 0.45 \
    {o_load_ready o_store_ready o_fetch_ready o_fetch_data_valid o_ur_valid o_uw_valid} 0.44] \
  fnp_umem [list \
    {i_abort} 0.45 \
    {i_fa_valid i_fb_valid} 0.47 \
    {i_dr_valid i_dw_valid i_wb_valid} 0.58] \
  fnp_dnet [list {i_abort} 0.45] \
  fnp_ce [list {i_lanes_valid} 0.62] \
  fnp_rnet [list {i_abort} 0.45] \
  fnp_acc [list \
    {i_abort} 0.45 \
    {o_wb_credit o_wb_valid o_nan} 0.44 \
    {o_quiet} 0.48] \
  fnp_vpu [list \
    {i_abort i_cmd_valid} 0.45 \
    {o_cmd_ready} 0.44] \
  fnp_top_glue [list \
    {_*} 0.54]]

# The top's two AND gates sit between the accumulation memory's quiet flag
# and the sequencer, and between the distribution networks' valids and the
# engines. The quiet flag follows the accumulation memory's input valid
# through 207 ps of logic and is ready by 0.52, so the gates' inputs are
# taken at 0.54 and their outputs must be ready by 0.62, where the sequencer
# and the engines take them. That leaves 0.08 of the period for the setup
# uncertainty, one gate and the port buffers of its own layout. The
# sequencer and the engines need at most 700 ps from these inputs to their
# flops.
set glue_output 0.38

# Ports wired straight to a top port, which keep a minimum delay of 0
set top_wired [dict create \
  fnp_top [list *] \
  fnp_csr [list $apb_ports] \
  fnp_dma [list $axi_ports]]

if {![dict exists $port_budgets $design]} {
  error "no port budgets for $design"
}

# Fraction of a port bit: the last pattern of the design that matches the
# port's name wins
proc port_fraction { port_name default } {
  global port_budgets design
  regsub {\[[0-9]+\]$} $port_name {} port_name
  set fraction $default
  foreach {patterns value} [dict get $port_budgets $design] {
    foreach pattern $patterns {
      if {[string match $pattern $port_name]} {
        set fraction $value
      }
    }
  }
  return $fraction
}

proc top_wired_port { port_name } {
  global top_wired design reset_port
  regsub {\[[0-9]+\]$} $port_name {} port_name
  if {$port_name == $reset_port} {
    return 1
  }
  if {![dict exists $top_wired $design]} {
    return 0
  }
  foreach patterns [dict get $top_wired $design] {
    foreach pattern $patterns {
      if {[string match $pattern $port_name]} {
        return 1
      }
    }
  }
  return 0
}

# Port delays count from the clock at the registers outside, which a tree
# like ours drives. Synthesis takes the tree into account by itself. In layout
# they count from the arrival of our clock at one of our registers, the one
# that starts the longest path to an output (-reference_pin), so they follow
# the tree at each corner. A virtual clock with one fixed latency left outputs
# 55 ps short of hold at BC, whose tree is shorter. The top's own cells have
# no register and no clock port, so their delays count from the ideal clock.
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
if {!$unplaced && [llength $clock_ports] > 0} {
  set reference_pin [port_reference_pin]
  if {$reference_pin == ""} {
    error "no register drives an output, so the port delays have no reference"
  }
  set reference_options [list -reference_pin $reference_pin]
}

# Port delays, reset included, one port at a time
if {$design == "fnp_top"} {
  set default_input $top_input
  set default_output $top_output
} elseif {$design == "fnp_top_glue"} {
  set default_input $unit_input
  set default_output $glue_output
} else {
  set default_input $unit_input
  set default_output $unit_output
}
set hold_input [expr {$unit_hold_input * $clock_period}]
set hold_output [expr {$unit_hold_output * $clock_period}]
if {$design == "fnp_top_glue"} {
  set hold_input $hold_output
}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$name == $reset_port && $design != "fnp_top"} {
    set fraction 0.25
  } else {
    set fraction [port_fraction $name $default_input]
  }
  set delay [expr {$fraction * $clock_period}]
  set_input_delay -clock core_clock {*}$reference_options -max $delay $port
  set minimum 0
  if {![top_wired_port $name]} {
    set minimum $hold_input
  }
  set_input_delay -clock core_clock {*}$reference_options -min $minimum $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  if {$design == "fnp_top" || $design == "fnp_top_glue"} {
    set fraction $default_output
  } else {
    set fraction [port_fraction $name $default_output]
  }
  set delay [expr {$fraction * $clock_period}]
  set_output_delay -clock core_clock {*}$reference_options -max $delay $port
  set minimum 0
  if {![top_wired_port $name]} {
    set minimum [expr {-$hold_output}]
  }
  set_output_delay -clock core_clock {*}$reference_options -min $minimum $port
}

# Before placement the reset net has no buffer tree yet, so its fan-out to
# every control register would set the worst path and hide the data paths.
# Synthesis sets FNP_UNPLACED and times data pins only. The layout times the
# reset as well, once placement has buffered it.
set reset_inputs [get_ports -quiet $reset_port]
if {$unplaced && [llength $reset_inputs] > 0} {
  set_false_path -from $reset_inputs
}
