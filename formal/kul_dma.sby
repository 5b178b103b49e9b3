# kul_dma at two reads and two writes outstanding, commands narrowed to 14 address bits
# and lengths below 32 beats: beats and responses per command, and bursts inside a 4 KB
# page. The read and write runs each keep the other side idle and are bounded at 12
# cycles (abc bmc3). The cover run shows a tracked read of more than one beat and a
# tracked write response within 16 cycles.
[tasks]
read
write
cover

[options]
read: mode bmc
read: depth 12
write: mode bmc
write: depth 12
cover: mode cover
cover: depth 16

[engines]
read: abc bmc3
write: abc bmc3
cover: smtbmc boolector

[script]
read: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dma_split.sv kul_dma_bursts.sv kul_dma_arb.sv kul_dma_rd.sv kul_dma_wr.sv kul_dma.sv kul_dma_split_checker.sv kul_dma_props.sv --top kul_dma_props -G WriteTraffic=0 -G AddrWidth=14 -G LenWidth=5
write: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dma_split.sv kul_dma_bursts.sv kul_dma_arb.sv kul_dma_rd.sv kul_dma_wr.sv kul_dma.sv kul_dma_split_checker.sv kul_dma_props.sv --top kul_dma_props -G ReadTraffic=0 -G AddrWidth=14 -G LenWidth=5
cover: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dma_split.sv kul_dma_bursts.sv kul_dma_arb.sv kul_dma_rd.sv kul_dma_wr.sv kul_dma.sv kul_dma_split_checker.sv kul_dma_props.sv --top kul_dma_props -G AddrWidth=14 -G LenWidth=5
prep -top kul_dma_props
# Flat memories give readable counterexample traces
memory_map

[files]
../rtl/common/kul_pkg.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_fifo.sv
../rtl/mem/kul_dma_split.sv
../rtl/mem/kul_dma_bursts.sv
../rtl/mem/kul_dma_arb.sv
../rtl/mem/kul_dma_rd.sv
../rtl/mem/kul_dma_wr.sv
../rtl/mem/kul_dma.sv
kul_dma_split_checker.sv
kul_dma_props.sv
