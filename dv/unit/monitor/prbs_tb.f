rtl/nnq_pkg.sv
rtl/butterfly/nnq_bf_csa.sv
rtl/monitor/nnq_snr_sum.sv
rtl/monitor/nnq_prbs_check.sv
dv/unit/monitor/nnq_prbs_check_tb.sv
