rtl/motion/kul_motion_pkg.sv
rtl/motion/kul_mv_rowstore.sv
rtl/motion/kul_ime_lane.sv
rtl/motion/kul_ime_min.sv
rtl/motion/kul_ime_sad.sv
rtl/motion/kul_ime.sv
rtl/motion/kul_fme_interp.sv
rtl/motion/kul_fme_satd.sv
rtl/motion/kul_fme_chroma.sv
rtl/motion/kul_fme_search.sv
rtl/motion/kul_fme_out.sv
rtl/motion/kul_fme_address.sv
rtl/motion/kul_fme_region.sv
rtl/motion/kul_fme_neighbours.sv
rtl/motion/kul_fme.sv
