-f rtl/common.f
rtl/ctrl/kul_mb_slice.sv
rtl/ctrl/kul_mb_ctrl.sv
dv/unit/kul_mb_ctrl/tb_mb_ctrl_bench.sv
dv/unit/kul_mb_ctrl/tb_kul_mb_ctrl.sv
formal/kul_done_checker.sv
dv/unit/kul_mb_ctrl/kul_mb_ctrl_binds.sv
