# Planted faults that cannot change an output, each a reset value that is overwritten
# before it is read. m29 runs kul_dbf with a copy of commit_epoch_q that resets as in the
# mutant and proves, unbounded (abc pdr), that every read of the register sees the same
# value in both. m16 is a miter of kul_fme_search and its mutant from reset with the same
# inputs, proved unbounded (abc pdr) on the step sequencer and the lane inputs.
[tasks]
m29 dbf
m16 search

[options]
mode prove

[engines]
abc pdr

[script]
# The filter core and the slot RAM are left as black boxes, so their outputs are
# free and the proof covers any behaviour of them
dbf: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dbf_pkg.sv kul_dbf_luma_filter.sv kul_dbf_chroma_filter.sv kul_dbf_params.sv kul_dbf_wb.sv kul_dbf_chain.sv kul_dbf_core.sv kul_dbf.sv kul_dbf_epoch_props.sv --top kul_dbf_epoch_props --blackboxed-module kul_dbf_core --blackboxed-module kul_ram_1r1w
dbf: prep -top kul_dbf_epoch_props
dbf: cutpoint -blackbox
search: read_slang -D SYNTHESIS kul_pkg.sv kul_motion_pkg.sv kul_fme_interp.sv kul_fme_satd.sv kul_fme_search.sv kul_fme_search_pair_props.sv --top kul_fme_search_pair_props
search: prep -top kul_fme_search_pair_props
# The mutation itself: the asynchronous load value of pair_y_q in u_mutant
search: cd kul_fme_search_pair_props
search: connect -port $driver$u_mutant.pair_y_q AD 2'b11
search: cd ..

[files]
../rtl/common/kul_pkg.sv
dbf: ../rtl/common/kul_ram_1r1w.sv
dbf: ../rtl/common/kul_fifo.sv
dbf: ../rtl/dbf/kul_dbf_pkg.sv
dbf: ../rtl/dbf/kul_dbf_luma_filter.sv
dbf: ../rtl/dbf/kul_dbf_chroma_filter.sv
dbf: ../rtl/dbf/kul_dbf_params.sv
dbf: ../rtl/dbf/kul_dbf_wb.sv
dbf: ../rtl/dbf/kul_dbf_chain.sv
dbf: ../rtl/dbf/kul_dbf_core.sv
dbf: ../rtl/dbf/kul_dbf.sv
dbf: kul_dbf_epoch_props.sv
search: ../rtl/motion/kul_motion_pkg.sv
search: ../rtl/motion/kul_fme_interp.sv
search: ../rtl/motion/kul_fme_satd.sv
search: ../rtl/motion/kul_fme_search.sv
search: kul_fme_search_pair_props.sv
