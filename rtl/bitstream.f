rtl/bitstream/kul_cavlc_pkg.sv
rtl/bitstream/kul_cavlc_tables_pkg.sv
rtl/bitstream/kul_cavlc_scan.sv
rtl/bitstream/kul_cavlc_len.sv
rtl/bitstream/kul_ec_block.sv
rtl/bitstream/kul_ec_pack.sv
rtl/bitstream/kul_ec_front.sv
rtl/bitstream/kul_ec.sv
rtl/bitstream/kul_nal_items.sv
rtl/bitstream/kul_nal_size.sv
rtl/bitstream/kul_nal_hold.sv
rtl/bitstream/kul_nal_pack.sv
rtl/bitstream/kul_nal_check.sv
rtl/bitstream/kul_nal_ring.sv
rtl/bitstream/kul_nal_stream.sv
rtl/bitstream/kul_nal_out.sv
rtl/bitstream/kul_nal.sv
