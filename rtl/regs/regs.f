rtl/regs/nnq_regs.sv
