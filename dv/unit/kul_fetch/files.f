-f rtl/common.f
rtl/mem/kul_dma_rd_track.sv
rtl/mem/kul_fetch_req.sv
rtl/mem/kul_fetch_out.sv
rtl/mem/kul_fetch.sv
dv/unit/common_mem/kul_tb_rd_memory.sv
dv/unit/kul_fetch/tb_kul_fetch.sv
