# kul_fifo order and occupancy at small sizes: flops at depth 4, and RAM at depths 5, 3
# and 6 (RAMs of 3, 1 and 4 entries). The equiv tasks show that both storage kinds give the
# same port values cycle by cycle at depths 5, 3 and 6. The prove and equiv tasks are
# unbounded (abc pdr). The cover
# tasks reach a full FIFO with the tracked entry last, and its exit, within 16 cycles,
# which shows that the assumptions leave that traffic possible.
[tasks]
flop_prove flop prove
ram_prove ram prove
ram1_prove ram1 prove
ram4_prove ram4 prove
equiv5 equiv prove
equiv3 equiv prove
equiv6 equiv prove
flop_cover flop cover
ram_cover ram cover
ram1_cover ram1 cover
ram4_cover ram4 cover

[options]
prove: mode prove
equiv: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
equiv: abc pdr
cover: smtbmc boolector

[script]
flop: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_checker.sv kul_fifo_props.sv --top kul_fifo_props -G Depth=4 -G PayloadWidth=3 -G ExpectRam=0
ram: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_checker.sv kul_fifo_props.sv --top kul_fifo_props -G Depth=5 -G PayloadWidth=3 -G MaxFlopBits=0 -G ExpectRam=1
ram1: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_checker.sv kul_fifo_props.sv --top kul_fifo_props -G Depth=3 -G PayloadWidth=3 -G MaxFlopBits=0 -G ExpectRam=1
ram4: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_checker.sv kul_fifo_props.sv --top kul_fifo_props -G Depth=6 -G PayloadWidth=3 -G MaxFlopBits=0 -G ExpectRam=1
equiv5: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_equiv.sv --top kul_fifo_equiv -G Depth=5 -G Width=4
equiv3: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_equiv.sv --top kul_fifo_equiv -G Depth=3 -G Width=4
equiv6: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_fifo_equiv.sv --top kul_fifo_equiv -G Depth=6 -G Width=4
~equiv: prep -top kul_fifo_props
equiv: prep -top kul_fifo_equiv
# Flat memories give readable counterexample traces
memory_map

[files]
../rtl/common/kul_pkg.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_fifo.sv
../dv/unit/kul_fifo/kul_fifo_checker.sv
kul_fifo_props.sv
kul_fifo_equiv.sv
