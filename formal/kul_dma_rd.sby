# kul_dma_rd at 4 bursts in flight with its commands narrowed to 8 address bits and 5
# length bits and one data bit compared. The route task leaves the R channel free (any
# beat on either ID at any time) and proves, unbounded (abc pdr), that every beat reaches
# the client of its ID in order, once. The cover task fills 4 bursts in flight across both
# IDs with an in-order subordinate and delivers a tracked beat, within 24 cycles.
[tasks]
route4
cover

[options]
route4: mode prove
cover: mode cover
cover: depth 24

[engines]
route4: abc pdr
cover: smtbmc boolector

[script]
route4: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dma_split.sv kul_dma_bursts.sv kul_dma_arb.sv kul_dma_rd.sv kul_dma_rd_checker.sv kul_dma_rd_props.sv --top kul_dma_rd_props -G Outstanding=4 -G CheckCommands=0 -G FreeResponses=1
cover: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dma_split.sv kul_dma_bursts.sv kul_dma_arb.sv kul_dma_rd.sv kul_dma_rd_checker.sv kul_dma_rd_props.sv --top kul_dma_rd_props -G Outstanding=4
prep -top kul_dma_rd_props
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
kul_dma_rd_checker.sv
kul_dma_rd_props.sv
