rtl/ctrl/kul_regs_pkg.sv
rtl/ctrl/kul_regs_check.sv
rtl/ctrl/kul_regs_params.sv
rtl/ctrl/kul_regs_monitor.sv
rtl/ctrl/kul_regs.sv
rtl/ctrl/kul_mb_slice.sv
rtl/ctrl/kul_mb_ctrl.sv
rtl/ctrl/kul_rc_mul.sv
rtl/ctrl/kul_rc_div.sv
rtl/ctrl/kul_rc_mb.sv
rtl/ctrl/kul_rc.sv
rtl/ctrl/kul_ctrl.sv
