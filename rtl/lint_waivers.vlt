`verilator_config
// The package carries constants used by only some builds
lint_off -rule UNUSEDPARAM -file "*kul_pkg.sv"
