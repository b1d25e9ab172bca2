`verilator_config

// The package holds constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*/common/fnp_pkg.sv"

// The step record helpers take a whole step and each reads only the fields of
// one network or of the engine control
lint_off -rule UNUSEDSIGNAL -file "*/cmd/fnp_cmd_pkg.sv" -match "*function variable*'step'*"
