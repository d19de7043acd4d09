`verilator_config

// Shared package constants are used by some builds and not others
lint_off -rule UNUSEDPARAM -file "*/tsd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tsd_l1_pkg.sv"
