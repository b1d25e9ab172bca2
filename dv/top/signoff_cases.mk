# Aborts with bursts and accumulations in flight, kept to the four-engine
# build so that they also run in Verilator, and counter values checked exactly
TOP_ABORT_FLIGHT_CASES := abort_bursts abort_accumulate abort_rerun
TOP_MODEL_CASES += $(TOP_ABORT_FLIGHT_CASES) counters_exact
TOP_VLT_CASES   += $(TOP_ABORT_FLIGHT_CASES)
