# kul_dma_split: contiguous bursts of at most 16 beats inside a 4 KB page that add up to
# the command. The prove task is unbounded (abc pdr), the cover task runs 8 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS kul_pkg.sv kul_dma_split.sv kul_dma_split_checker.sv kul_dma_split_props.sv --top kul_dma_split_props
prep -top kul_dma_split_props

[files]
../rtl/common/kul_pkg.sv
../rtl/mem/kul_dma_split.sv
kul_dma_split_checker.sv
kul_dma_split_props.sv
