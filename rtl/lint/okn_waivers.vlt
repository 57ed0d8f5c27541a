`verilator_config
// The package holds constants for every unit and for software, so any one build uses only some.
lint_off -rule UNUSEDPARAM -file "*/okn_pkg.sv"
// The synchronizer's last stage is the asynchronous reset of everything else by design.
lint_off -rule SYNCASYNCNET -file "*/okn_reset_sync.sv"
// The time base is left at the top for the testbench to observe and force.
lint_off -rule UNUSEDSIGNAL -file "*/okn_top.sv" -match "*reg_all_time*"
