-f rtl/common.f
-f rtl/ctrl.f
-f rtl/intra.f
-f rtl/rec.f
-f rtl/bitstream.f
-f rtl/stream.f
rtl/top/kul_enc_intra_top.sv
