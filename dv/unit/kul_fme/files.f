-f rtl/common.f
-f rtl/motion.f
+incdir+dv/model
dv/unit/kul_fme/tb_kul_fme.sv
