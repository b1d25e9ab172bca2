# Layout hook before the first step (PRE_SYNTH_TCL)
#
# Steps keep the units' ports as they are, so that buffers, ties and the
# clock tree stay on one side of each port. Without it the routed netlist left
# a unit output undriven once a buffer behind it moved out, and the unit could
# no longer be proved alone.
set_opt_config -keep_module_ports 1
