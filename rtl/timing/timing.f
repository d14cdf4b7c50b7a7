rtl/timing/nnq_timing_filter.sv
rtl/timing/nnq_timing.sv
