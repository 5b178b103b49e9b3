-f rtl/common.f
rtl/ctrl/kul_regs_pkg.sv
rtl/ctrl/kul_regs_check.sv
rtl/ctrl/kul_regs_params.sv
rtl/ctrl/kul_regs_monitor.sv
rtl/ctrl/kul_regs.sv
dv/tb/kul_apb_master.sv
dv/tb/kul_apb_checker.sv
dv/unit/kul_regs/tb_kul_regs.sv
formal/kul_regs_done_checker.sv
dv/unit/kul_regs/kul_regs_binds.sv
