# kul_refwin at 4 slots with free inputs, unbounded. The owned task proves that a
# completed strip is never replaced while a lock holds it or a granted request covers it,
# by induction over two cycles. The written task proves that no read beat is written into
# a completed slot, by induction over two cycles with the tracking lemmas of the props
# file. The release task adds a DMA that takes a command within 2 cycles and ends the
# oldest command within 2 cycles of the one before, and proves that a strip is complete
# within 43 cycles of the fetch picking its slot, by induction over five cycles with the
# release lemmas and the properties of the other tasks taken as assumptions. The cover
# task reaches a fetch beside a held lock and a completed strip, within 16 cycles.
[tasks]
owned
written
release
cover

[options]
owned: mode prove
owned: depth 2
written: mode prove
written: depth 2
release: mode prove
release: depth 5
cover: mode cover
cover: depth 16

[engines]
owned: smtbmc yices
written: smtbmc yices
release: smtbmc yices
cover: smtbmc boolector

[script]
owned: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_ram_sp.sv kul_fifo.sv kul_dma_rd_track.sv kul_refwin_port.sv kul_refwin.sv kul_refwin_checker.sv kul_refwin_release_checker.sv kul_refwin_props.sv --top kul_refwin_props
written: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_ram_sp.sv kul_fifo.sv kul_dma_rd_track.sv kul_refwin_port.sv kul_refwin.sv kul_refwin_checker.sv kul_refwin_release_checker.sv kul_refwin_props.sv --top kul_refwin_props
release: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_ram_sp.sv kul_fifo.sv kul_dma_rd_track.sv kul_refwin_port.sv kul_refwin.sv kul_refwin_checker.sv kul_refwin_release_checker.sv kul_refwin_props.sv --top kul_refwin_props -G CheckRelease=1
cover: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_ram_sp.sv kul_fifo.sv kul_dma_rd_track.sv kul_refwin_port.sv kul_refwin.sv kul_refwin_checker.sv kul_refwin_release_checker.sv kul_refwin_props.sv --top kul_refwin_props -G CheckRelease=1
prep -top kul_refwin_props
memory_map
# The lock ranges are free anyway, so the strip multipliers of the clients become free
# values
flatten
cutpoint t:$mul a:src=*kul_refwin_port.sv* %i
owned: chformal -assert -remove t:$check c:*owned_slot_kept %d
written: chformal -assert -remove c:*owned_slot_kept c:*strip_released
release: chformal -assert2assume t:$check c:*strip_released c:*release_* %u %d

[files]
../rtl/common/kul_pkg.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_ram_sp.sv
../rtl/common/kul_fifo.sv
../rtl/mem/kul_dma_rd_track.sv
../rtl/mem/kul_refwin_port.sv
../rtl/mem/kul_refwin.sv
kul_refwin_checker.sv
kul_refwin_release_checker.sv
kul_refwin_props.sv
