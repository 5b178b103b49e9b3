# Mutant M44, unbounded by k-induction at depth 4: kul_rec with the real sequencer,
# transform control, result stage and output buffer. The other submodules and the RAMs
# are black boxes and the quantized levels are cut, so their outputs are free and the
# proof holds for any pixels, levels, sizes and neighbour data.
[tasks]
m44

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS kul_pkg.sv kul_ram_sp.sv kul_ram_1r1w.sv kul_fifo.sv kul_neighbour_avail.sv kul_cavlc_pkg.sv kul_cavlc_tables_pkg.sv kul_cavlc_scan.sv kul_cavlc_len.sv kul_rec_pkg.sv kul_rec_xform.sv kul_rec_dc.sv kul_rec_tsize.sv kul_rec_mvp.sv kul_rec_ipred_nxn.sv kul_rec_ipred16.sv kul_rec_in.sv kul_rec_record.sv kul_rec_bits.sv kul_rec_out.sv kul_rec_nbr.sv kul_rec_issue.sv kul_rec_pix.sv kul_rec_result.sv kul_rec_seq.sv kul_rec.sv kul_rec_lvl_checker.sv kul_rec_lvl_props.sv --top kul_rec_lvl_props --blackboxed-module kul_ram_sp --blackboxed-module kul_ram_1r1w --blackboxed-module kul_rec_in --blackboxed-module kul_rec_mvp --blackboxed-module kul_rec_dc --blackboxed-module kul_rec_tsize --blackboxed-module kul_rec_nbr --blackboxed-module kul_rec_pix --blackboxed-module kul_rec_bits
prep -top kul_rec_lvl_props
cutpoint -blackbox
# Only the count of nonzero levels reaches the property
cutpoint kul_rec_lvl_props/u_rec.u_xform.s4_level_q
# The walk of the output buffer is left free: any slot that is full may be read at any
# entry of its coded mask at any time, and a slot may be freed at any time after its commit
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.ec_slot_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.blk_cursor_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.blk_rd_pending_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.blk_fifo_count
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.rec_sent_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.blk_done_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.ec_done_q
cutpoint kul_rec_lvl_props/u_rec.u_result.u_out.dbf_done_q
# The skip vector from kul_rec_mvp is free, so comparing it with the macroblock vector is too
cutpoint kul_rec_lvl_props/u_rec.u_seq.mv_q
opt_clean

[files]
../rtl/common/kul_pkg.sv
../rtl/common/kul_ram_sp.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_fifo.sv
../rtl/common/kul_neighbour_avail.sv
../rtl/bitstream/kul_cavlc_pkg.sv
../rtl/bitstream/kul_cavlc_tables_pkg.sv
../rtl/bitstream/kul_cavlc_scan.sv
../rtl/bitstream/kul_cavlc_len.sv
../rtl/rec/kul_rec_pkg.sv
../rtl/rec/kul_rec_xform.sv
../rtl/rec/kul_rec_dc.sv
../rtl/rec/kul_rec_tsize.sv
../rtl/rec/kul_rec_mvp.sv
../rtl/rec/kul_rec_ipred_nxn.sv
../rtl/rec/kul_rec_ipred16.sv
../rtl/rec/kul_rec_in.sv
../rtl/rec/kul_rec_record.sv
../rtl/rec/kul_rec_bits.sv
../rtl/rec/kul_rec_out.sv
../rtl/rec/kul_rec_nbr.sv
../rtl/rec/kul_rec_issue.sv
../rtl/rec/kul_rec_pix.sv
../rtl/rec/kul_rec_result.sv
../rtl/rec/kul_rec_seq.sv
../rtl/rec/kul_rec.sv
kul_rec_lvl_checker.sv
kul_rec_lvl_props.sv
kul_rec_harness.svh
