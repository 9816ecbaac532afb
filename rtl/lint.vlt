`verilator_config

// The package holds shared constants for every unit and for software, so a
// build that leaves some of them unread is expected.
lint_off -rule UNUSEDPARAM -file "*/mfh_pkg.sv"
