`verilator_config
// Package constants serve every unit and the testbenches, and no single build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cfe_pkg.sv"
// The assertions' disable iff samples the reset like data; every flop uses it asynchronously
lint_off -rule SYNCASYNCNET
// The stored micro-op drops the PC and target on packing and takes only the window bits back on unpacking
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/cfe_pkg.sv" -match "*function variable*"
