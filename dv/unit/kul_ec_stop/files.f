-f rtl/common.f
+incdir+dv/model
rtl/bitstream/kul_cavlc_pkg.sv
rtl/bitstream/kul_cavlc_tables_pkg.sv
rtl/bitstream/kul_cavlc_scan.sv
rtl/bitstream/kul_cavlc_len.sv
rtl/bitstream/kul_ec_block.sv
rtl/bitstream/kul_ec_pack.sv
rtl/bitstream/kul_ec_front.sv
rtl/bitstream/kul_ec.sv
dv/unit/kul_ec/tb_cavlc_tables.sv
dv/unit/kul_ec/tb_kul_ec.sv
dv/unit/kul_ec_stop/tb_kul_ec_stop.sv
