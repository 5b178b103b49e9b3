dv/tb/kul_axi_mem.sv
dv/tb/kul_axi_checker.sv
dv/tb/kul_tb_regs_pkg.sv
dv/tb/kul_apb_master.sv
dv/tb/kul_apb_checker.sv
dv/tb/kul_axis_source.sv
dv/tb/kul_axis_sink.sv
dv/tb/kul_stage_monitor.sv
dv/tb/tb_enc_top.sv
