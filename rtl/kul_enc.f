rtl/common/kul_pkg.sv
rtl/common/kul_ram_sp.sv
rtl/common/kul_ram_1r1w.sv
rtl/common/kul_fifo.sv
rtl/common/kul_reset_sync.sv
rtl/common/kul_neighbour_avail.sv
-f rtl/units.f
rtl/top/kul_enc_top.sv
