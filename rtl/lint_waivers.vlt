`verilator_config
// The package carries constants used by only some builds
lint_off -rule UNUSEDPARAM -file "*kul_pkg.sv"
// The availability functions take the whole token and read only some fields of it
lint_off -rule UNUSEDSIGNAL -file "*kul_pkg.sv"
// The synchronized reset drives the asynchronous resets and the disable clauses of assertions
lint_off -rule SYNCASYNCNET
// Occupancy outputs of FIFOs that a unit does not need are left open on purpose
lint_off -rule PINCONNECTEMPTY
