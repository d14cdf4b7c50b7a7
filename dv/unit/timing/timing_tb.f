rtl/nnq_pkg.sv
rtl/butterfly/nnq_bf_csa.sv
rtl/timing/nnq_timing_filter.sv
rtl/timing/nnq_timing.sv
dv/unit/timing/nnq_timing_tb.sv
