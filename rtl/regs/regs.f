rtl/regs/nnq_regs_pkg.sv
rtl/common/nnq_apb_slave.sv
rtl/regs/nnq_regs_counters.sv
rtl/regs/nnq_regs_taps.sv
rtl/regs/nnq_regs.sv
