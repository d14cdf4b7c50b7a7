rtl/regs/nnq_regs_counters.sv
rtl/regs/nnq_regs.sv
