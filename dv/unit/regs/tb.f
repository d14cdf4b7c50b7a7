rtl/nnq_pkg.sv
-f rtl/regs/regs.f
dv/unit/regs/nnq_regs_tb.sv
