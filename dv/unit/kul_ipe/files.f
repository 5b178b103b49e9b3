+incdir+dv/model
-f rtl/common.f
-f rtl/intra.f
dv/unit/kul_ipe/tb_kul_ipe.sv
