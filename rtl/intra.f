rtl/intra/kul_ipe_pkg.sv
rtl/intra/kul_ipe_satd.sv
rtl/intra/kul_ipe_pred.sv
rtl/intra/kul_ipe_decide.sv
rtl/intra/kul_ipe.sv
