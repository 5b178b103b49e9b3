dv/cover/kul_cover_cavlc.sv
dv/cover/kul_cover_mb.sv
dv/cover/kul_cover_nal.sv
dv/cover/kul_cover_ring.sv
dv/cover/kul_cover_regs.sv
dv/cover/kul_cover_dma.sv
dv/cover/kul_cover_bind.sv
