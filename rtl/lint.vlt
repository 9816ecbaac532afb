`verilator_config

// The package holds shared constants for every unit and for software, so a
// build that leaves some of them unread is expected.
lint_off -rule UNUSEDPARAM -file "*/mfh_pkg.sv"

// The assertion macros disable on the asynchronous reset, which Verilator
// reports as a reset used both as async and as sync data.
lint_off -rule SYNCASYNCNET -file "*mfh_*.sv"
