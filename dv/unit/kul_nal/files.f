-f rtl/common.f
+incdir+dv/model
rtl/bitstream/kul_cavlc_pkg.sv
rtl/bitstream/kul_cavlc_tables_pkg.sv
rtl/bitstream/kul_nal_items.sv
rtl/bitstream/kul_nal_size.sv
rtl/bitstream/kul_nal_hold.sv
rtl/bitstream/kul_nal_pack.sv
rtl/bitstream/kul_nal_check.sv
rtl/bitstream/kul_nal_ring.sv
rtl/bitstream/kul_nal_out.sv
rtl/bitstream/kul_nal.sv
dv/unit/kul_nal/tb_kul_nal.sv
formal/kul_nal_hold_checker.sv
dv/unit/kul_nal/kul_nal_binds.sv
