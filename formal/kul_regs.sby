# kul_regs with kul_mb_ctrl, free inputs and a legal APB master: every accepted push is
# queued, popped and answered by exactly one record that software reads back once and in
# order, with status 1 for a stop started by an AXI error and the status 3 records of a
# stop. Unbounded (abc pdr). The cover task reads back a status-1 record and a status-3
# record behind it, within 24 cycles.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -D SYNTHESIS kul_pkg.sv kul_regs_pkg.sv kul_ram_1r1w.sv kul_fifo.sv kul_regs_check.sv kul_regs_params.sv kul_regs_monitor.sv kul_regs.sv kul_mb_slice.sv kul_mb_ctrl.sv kul_done_checker.sv kul_regs_done_checker.sv kul_regs_props.sv --top kul_regs_props
prep -top kul_regs_props
memory_map

[files]
../rtl/common/kul_pkg.sv
../rtl/ctrl/kul_regs_pkg.sv
../rtl/common/kul_ram_1r1w.sv
../rtl/common/kul_fifo.sv
../rtl/ctrl/kul_regs_check.sv
../rtl/ctrl/kul_regs_params.sv
../rtl/ctrl/kul_regs_monitor.sv
../rtl/ctrl/kul_regs.sv
../rtl/ctrl/kul_mb_slice.sv
../rtl/ctrl/kul_mb_ctrl.sv
kul_done_checker.sv
kul_regs_done_checker.sv
kul_regs_props.sv
