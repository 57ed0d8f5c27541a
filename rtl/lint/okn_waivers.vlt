`verilator_config
// The package holds constants for every unit and for software, so any one build uses only some.
lint_off -rule UNUSEDPARAM -file "*/okn_pkg.sv"
