rtl/mem/kul_dma_split.sv
rtl/mem/kul_dma_rd.sv
rtl/mem/kul_dma_wr.sv
rtl/mem/kul_dma.sv
