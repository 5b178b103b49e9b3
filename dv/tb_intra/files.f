-f rtl/kul_enc_intra.f
dv/tb/kul_tb_regs_pkg.sv
dv/tb/kul_apb_master.sv
dv/tb/kul_apb_checker.sv
dv/tb/kul_axis_source.sv
dv/tb/kul_axis_sink.sv
dv/tb_intra/kul_axis_rules.sv
dv/tb_intra/kul_bs_monitor.sv
dv/tb_intra/tb_enc_intra_top.sv
