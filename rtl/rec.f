rtl/rec/kul_rec_pkg.sv
rtl/rec/kul_rec_xform.sv
rtl/rec/kul_rec_dc.sv
rtl/rec/kul_rec_tsize.sv
rtl/rec/kul_rec_mvp.sv
rtl/rec/kul_rec_ipred_nxn.sv
rtl/rec/kul_rec_ipred16.sv
rtl/rec/kul_rec_in.sv
rtl/rec/kul_rec_record.sv
rtl/rec/kul_rec_bits.sv
rtl/rec/kul_rec_out.sv
rtl/rec/kul_rec_nbr.sv
rtl/rec/kul_rec_issue.sv
rtl/rec/kul_rec_pix.sv
rtl/rec/kul_rec_result.sv
rtl/rec/kul_rec_seq.sv
rtl/rec/kul_rec.sv
