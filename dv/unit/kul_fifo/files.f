-f rtl/common.f
dv/unit/kul_fifo/kul_fifo_checker.sv
formal/kul_fifo_equiv.sv
dv/unit/kul_fifo/tb_kul_fifo_lane.sv
dv/unit/kul_fifo/tb_kul_fifo.sv
