# Mutant M31 against the original kul_regs_monitor, run by scripts/formal.sh from a folder
# that holds the mutated file as mutant.sv
[gold]
read_slang -D SYNTHESIS rtl/common/kul_pkg.sv rtl/ctrl/kul_regs_monitor.sv --top kul_regs_monitor
prep -flatten -top kul_regs_monitor

[gate]
read_slang -D SYNTHESIS rtl/common/kul_pkg.sv mutant.sv --top kul_regs_monitor
prep -flatten -top kul_regs_monitor

[strategy sat]
use sat
depth 2
