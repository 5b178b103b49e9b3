-f rtl/common.f
-f rtl/motion.f
+incdir+dv/model
dv/unit/common_win/kul_win_responder.sv
dv/unit/kul_fme/tb_kul_fme.sv
