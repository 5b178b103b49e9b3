-f rtl/common.f
-f rtl/motion.f
+incdir+dv/model
dv/unit/common_win/kul_win_responder.sv
dv/unit/kul_ime/tb_kul_ime.sv
dv/unit/kul_ime_small/tb_kul_ime_small.sv
