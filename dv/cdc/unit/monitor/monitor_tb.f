rtl/cdc/nnq_cdc_sin_pkg.sv
rtl/cdc/nnq_cdc_pkg.sv
rtl/cdc/nnq_cdc_monitor_slice.sv
rtl/cdc/nnq_cdc_monitor.sv
dv/cdc/unit/monitor/nnq_cdc_monitor_tb.sv
