-f rtl/common.f
+incdir+dv/model
rtl/ctrl/kul_rc_mul.sv
rtl/ctrl/kul_rc_div.sv
rtl/ctrl/kul_rc_mb.sv
rtl/ctrl/kul_rc.sv
dv/unit/kul_rc/tb_kul_rc.sv
