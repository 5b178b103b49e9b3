`verilator_config
// The package carries constants used by only some builds
lint_off -rule UNUSEDPARAM -file "*kul_pkg.sv"
// The availability functions take the whole token and read only some fields of it
lint_off -rule UNUSEDSIGNAL -file "*kul_pkg.sv"
// The synchronized reset drives the asynchronous resets and the disable clauses of assertions
lint_off -rule SYNCASYNCNET
// Occupancy outputs of FIFOs that a unit does not need, and the outputs of kul_ctrl that
// only the other build uses (RESUME and the idle abort), are left open on purpose
lint_off -rule PINCONNECTEMPTY
// The bitstream units read struct ports, wide function arguments and merge windows in part
lint_off -rule UNUSEDSIGNAL -file "*rtl/bitstream/*"
// The packer's control codes are shared with the ring writer, which decodes them
lint_off -rule UNUSEDPARAM -file "*kul_nal_pack.sv"
// OnePort picks the macro family, which only the macro-mapped build (KUL_FAKERAM) has
lint_off -rule UNUSEDPARAM -file "*kul_ram_1r1w.sv" -match "*OnePort*"
