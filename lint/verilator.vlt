`verilator_config

// The package holds constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*/common/fnp_pkg.sv"
