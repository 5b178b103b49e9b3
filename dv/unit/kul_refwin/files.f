-f rtl/common.f
rtl/mem/kul_dma_rd_track.sv
rtl/mem/kul_refwin_port.sv
rtl/mem/kul_refwin.sv
dv/unit/common_mem/kul_tb_rd_memory.sv
dv/unit/kul_refwin/tb_kul_refwin.sv
formal/kul_refwin_checker.sv
formal/kul_refwin_release_checker.sv
dv/unit/kul_refwin/kul_refwin_binds.sv
