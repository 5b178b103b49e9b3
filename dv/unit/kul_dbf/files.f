+incdir+dv/model
-f rtl/common.f
-f rtl/dbf.f
dv/unit/kul_dbf/tb_kul_dbf.sv
