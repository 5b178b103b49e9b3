+incdir+dv/model
-f rtl/common.f
-f rtl/dbf.f
dv/unit/kul_dbf/tb_kul_dbf.sv
dv/unit/kul_dbf_stop/tb_kul_dbf_stop.sv
