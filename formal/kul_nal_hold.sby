# kul_nal_hold at a store of 4 items and 2 data bits: order, acceptance, rollback and
# occupancy, unbounded (abc pdr). The cover task fills the store after a rollback and
# shows a tracked item leaving, within 20 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_nal_hold.sv kul_nal_hold_checker.sv kul_nal_hold_props.sv --top kul_nal_hold_props -G Depth=4 -G Width=2
prep -top kul_nal_hold_props
# Flat memories give readable counterexample traces
memory_map

[files]
../rtl/common/kul_pkg.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_fifo.sv
../rtl/bitstream/kul_nal_hold.sv
kul_nal_hold_checker.sv
kul_nal_hold_props.sv
