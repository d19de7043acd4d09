`verilator_config

// Shared package constants are used by some builds and not others
lint_off -rule UNUSEDPARAM -file "*/tsd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/tsd_l1_pkg.sv"

// Address field helpers take a whole address and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*/tsd_pkg.sv"

// The synchronizer's flops feed every asynchronous reset of the design, as intended
lint_off -rule SYNCASYNCNET -file "*/tsd_reset_sync.sv"

// The L2 package serves the banks, the AXI master and the checkers, each using part of it
lint_off -rule UNUSEDPARAM -file "*/tsd_l2_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/tsd_l2_pkg.sv"
