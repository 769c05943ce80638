`verilator_config

// Package constants serve some units or builds only
lint_off -rule UNUSEDPARAM -file "*/lst_pkg.sv"

// The lint wrapper leaves the top ports open on purpose
lint_off -rule PINMISSING -file "*/lst_lint_minimal.sv"

// Assertions read the asynchronous reset through disable iff
lint_off -rule SYNCASYNCNET
