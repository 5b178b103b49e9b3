-f rtl/common.f
rtl/mem/kul_refwin_port.sv
rtl/mem/kul_refwin.sv
dv/unit/kul_refwin/tb_kul_refwin.sv
