-f rtl/ctrl.f
-f rtl/mem.f
-f rtl/motion.f
-f rtl/intra.f
-f rtl/rec.f
-f rtl/bitstream.f
-f rtl/dbf.f
