-f rtl/common.f
rtl/mem/kul_dma_split.sv
rtl/mem/kul_dma_bursts.sv
rtl/mem/kul_dma_arb.sv
rtl/mem/kul_dma_rd.sv
rtl/mem/kul_dma_wr.sv
rtl/mem/kul_dma.sv
dv/tb/kul_axi_mem.sv
dv/tb/kul_axi_checker.sv
dv/unit/kul_dma/tb_kul_dma.sv
formal/kul_dma_rd_checker.sv
dv/unit/kul_dma/kul_dma_binds.sv
