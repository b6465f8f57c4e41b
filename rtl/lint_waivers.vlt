`verilator_config
// Configuration values and wire constants that a given build does not use
lint_off -rule UNUSEDPARAM -file "*/bfh_pkg.sv"
// Assertions name the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
