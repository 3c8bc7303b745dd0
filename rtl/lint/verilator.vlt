`verilator_config

// Package constants serve every unit and build, so any one design leaves some unread
lint_off -rule UNUSEDPARAM -file "*/pkg/mdn_pkg.sv"

// Assertions disable on the reset, which counts as a synchronous use beside the flops' asynchronous one
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
