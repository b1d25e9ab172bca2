# Aborts with bursts and accumulations in flight, kept to the four-engine
# build so that they also run in Verilator, and counter values checked exactly
TOP_ABORT_FLIGHT_CASES := abort_bursts abort_accumulate abort_rerun
TOP_MODEL_CASES += $(TOP_ABORT_FLIGHT_CASES) counters_exact
TOP_VLT_CASES   += $(TOP_ABORT_FLIGHT_CASES)
# Stationary preloads beside compute and the layout switch across mode changes, and
# aborts started from an observed state: with a compute and a preload in flight
# (four-engine build, also in Verilator) and with a fetch losing banks
TOP_PRELOAD_CASES := preload_mix preload_order preload_inflight preload_layout_switch \
                     abort_conflict
TOP_MODEL_CASES += $(TOP_PRELOAD_CASES) preload_abort
TOP_VLT_CASES   += preload_abort
