-f rtl/common.f
rtl/bitstream/kul_cavlc_pkg.sv
rtl/bitstream/kul_cavlc_tables_pkg.sv
rtl/bitstream/kul_cavlc_scan.sv
rtl/bitstream/kul_cavlc_len.sv
-f rtl/rec.f
+incdir+dv/model
dv/unit/kul_rec/kul_rec_ref_pkg.sv
dv/unit/kul_rec/tb_xform.sv
dv/unit/kul_rec/tb_rec_mb.sv
dv/unit/kul_rec/tb_kul_rec.sv
formal/kul_rec_lvl_checker.sv
dv/unit/kul_rec/kul_rec_binds.sv
