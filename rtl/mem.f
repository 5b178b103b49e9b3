rtl/mem/kul_dma_split.sv
rtl/mem/kul_dma_bursts.sv
rtl/mem/kul_dma_arb.sv
rtl/mem/kul_dma_rd_track.sv
rtl/mem/kul_dma_rd.sv
rtl/mem/kul_dma_wr.sv
rtl/mem/kul_dma.sv
rtl/mem/kul_fetch_req.sv
rtl/mem/kul_fetch_out.sv
rtl/mem/kul_fetch.sv
rtl/mem/kul_refwin_port.sv
rtl/mem/kul_refwin.sv
