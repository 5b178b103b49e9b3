# Planted faults that cannot change an output, each a reset value that is overwritten
# before it is read. m29 runs kul_dbf with a copy of commit_epoch_q that resets as in the
# mutant and proves, unbounded (abc pdr), that every read of the register sees the same
# value in both. m16 is a miter of kul_fme_search and its mutant from reset with the same
# inputs, proved unbounded (abc pdr) on the step sequencer and the lane inputs. m17 runs
# kul_rec with a copy of up_q that resets as in the mutant and loads where up_q loads, with
# the RAMs and the submodules as black boxes, so their outputs are free, and proves (abc pdr) that the sequencer reaches no state that
# reads up_q before the first load and that the copy equals up_q from then on.
[tasks]
m29 dbf
m16 search
m17 rec
m45 rcmb
m48 bits
m55 dczeros
m56 region

[options]
mode prove
bits: depth 4

[engines]
~bits: abc pdr
# A block enters the length pipeline the cycle after both registers load, so a short
# induction closes this one
bits: smtbmc

[script]
# The filter core and the slot RAM are left as black boxes, so their outputs are
# free and the proof covers any behaviour of them
dbf: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_dbf_pkg.sv kul_dbf_filter.sv kul_dbf_params.sv kul_dbf_wb.sv kul_dbf_chain.sv kul_dbf_core.sv kul_dbf.sv kul_dbf_epoch_props.sv --top kul_dbf_epoch_props --blackboxed-module kul_dbf_core --blackboxed-module kul_ram_1r1w
dbf: prep -top kul_dbf_epoch_props
dbf: cutpoint -blackbox
search: read_slang -D SYNTHESIS kul_pkg.sv kul_motion_pkg.sv kul_fme_interp.sv kul_fme_satd.sv kul_fme_search.sv kul_fme_search_pair_props.sv --top kul_fme_search_pair_props
search: prep -top kul_fme_search_pair_props
# The mutation itself: the asynchronous load value of pair_y_q in u_mutant
search: cd kul_fme_search_pair_props
search: connect -port $driver$u_mutant.pair_y_q AD 2'b11
search: cd ..

rec: read_slang -D SYNTHESIS kul_pkg.sv kul_ram_sp.sv kul_ram_1r1w.sv kul_fifo.sv kul_neighbour_avail.sv kul_cavlc_pkg.sv kul_cavlc_tables_pkg.sv kul_cavlc_scan.sv kul_cavlc_len.sv kul_rec_pkg.sv kul_rec_xform.sv kul_rec_dc.sv kul_rec_tsize.sv kul_rec_mvp.sv kul_rec_ipred_nxn.sv kul_rec_ipred16.sv kul_rec_in.sv kul_rec_record.sv kul_rec_bits.sv kul_rec_out.sv kul_rec_nbr.sv kul_rec_issue.sv kul_rec_pix.sv kul_rec_result.sv kul_rec_seq.sv kul_rec.sv kul_rec_up_props.sv --top kul_rec_up_props --blackboxed-module kul_ram_sp --blackboxed-module kul_ram_1r1w --blackboxed-module kul_rec_in --blackboxed-module kul_rec_mvp --blackboxed-module kul_rec_xform --blackboxed-module kul_rec_dc --blackboxed-module kul_rec_tsize --blackboxed-module kul_rec_issue --blackboxed-module kul_rec_nbr --blackboxed-module kul_rec_pix --blackboxed-module kul_rec_result
rec: prep -top kul_rec_up_props
rec: cutpoint -blackbox

rcmb: read_slang -D SYNTHESIS kul_pkg.sv kul_rc_mb.sv kul_rc_mb_need_props.sv --top kul_rc_mb_need_props
rcmb: prep -top kul_rc_mb_need_props

bits: read_slang -D SYNTHESIS kul_pkg.sv kul_cavlc_pkg.sv kul_cavlc_tables_pkg.sv kul_cavlc_scan.sv kul_cavlc_len.sv kul_rec_pkg.sv kul_rec_bits.sv kul_rec_bits_dc_props.sv --top kul_rec_bits_dc_props
bits: prep -top kul_rec_bits_dc_props

dczeros: read_slang -D SYNTHESIS kul_pkg.sv kul_cavlc_pkg.sv kul_cavlc_tables_pkg.sv kul_cavlc_scan.sv kul_cavlc_dc_zeros_props.sv --top kul_cavlc_dc_zeros_props
dczeros: prep -top kul_cavlc_dc_zeros_props

region: read_slang -D SYNTHESIS kul_pkg.sv kul_fme_region.sv kul_fme_region_frac_props.sv --top kul_fme_region_frac_props
region: prep -top kul_fme_region_frac_props

[files]
../rtl/common/kul_pkg.sv
dbf: ../rtl/common/kul_ram_1r1w.sv
dbf: ../rtl/common/kul_fifo.sv
dbf: ../rtl/dbf/kul_dbf_pkg.sv
dbf: ../rtl/dbf/kul_dbf_filter.sv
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
rec: ../rtl/common/kul_ram_sp.sv
rec: ../rtl/common/kul_ram_1r1w.sv
rec: ../rtl/common/kul_fifo.sv
rec: ../rtl/common/kul_neighbour_avail.sv
rec: ../rtl/bitstream/kul_cavlc_pkg.sv
rec: ../rtl/bitstream/kul_cavlc_tables_pkg.sv
rec: ../rtl/bitstream/kul_cavlc_scan.sv
rec: ../rtl/bitstream/kul_cavlc_len.sv
rec: ../rtl/rec/kul_rec_pkg.sv
rec: ../rtl/rec/kul_rec_xform.sv
rec: ../rtl/rec/kul_rec_dc.sv
rec: ../rtl/rec/kul_rec_tsize.sv
rec: ../rtl/rec/kul_rec_mvp.sv
rec: ../rtl/rec/kul_rec_ipred_nxn.sv
rec: ../rtl/rec/kul_rec_ipred16.sv
rec: ../rtl/rec/kul_rec_in.sv
rec: ../rtl/rec/kul_rec_record.sv
rec: ../rtl/rec/kul_rec_bits.sv
rec: ../rtl/rec/kul_rec_out.sv
rec: ../rtl/rec/kul_rec_nbr.sv
rec: ../rtl/rec/kul_rec_issue.sv
rec: ../rtl/rec/kul_rec_pix.sv
rec: ../rtl/rec/kul_rec_result.sv
rec: ../rtl/rec/kul_rec_seq.sv
rec: ../rtl/rec/kul_rec.sv
rec: kul_rec_up_props.sv
rec: kul_rec_harness.svh
rcmb: ../rtl/ctrl/kul_rc_mb.sv
rcmb: kul_rc_mb_need_props.sv
bits: ../rtl/bitstream/kul_cavlc_pkg.sv
bits: ../rtl/bitstream/kul_cavlc_tables_pkg.sv
bits: ../rtl/bitstream/kul_cavlc_scan.sv
bits: ../rtl/bitstream/kul_cavlc_len.sv
bits: ../rtl/rec/kul_rec_pkg.sv
bits: ../rtl/rec/kul_rec_bits.sv
bits: kul_rec_bits_dc_props.sv
dczeros: ../rtl/bitstream/kul_cavlc_pkg.sv
dczeros: ../rtl/bitstream/kul_cavlc_tables_pkg.sv
dczeros: ../rtl/bitstream/kul_cavlc_scan.sv
dczeros: kul_cavlc_dc_zeros_props.sv
region: ../rtl/motion/kul_fme_region.sv
region: kul_fme_region_frac_props.sv
