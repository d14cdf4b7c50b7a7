rtl/nnq_pkg.sv
rtl/regs/nnq_regs.sv
dv/unit/regs/nnq_regs_tb.sv
