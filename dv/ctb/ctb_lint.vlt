`verilator_config
// The package serves every unit, and the buffer alone uses few of its constants
lint_off -rule UNUSEDPARAM -file "*/mfh_pkg.sv"
// Assertions use the reset in disable iff, while the flops use it asynchronously
lint_off -rule SYNCASYNCNET -file "*/mfh_*.sv"
