rtl/nnq_pkg.sv
rtl/butterfly/nnq_bf_csa.sv
rtl/monitor/nnq_snr_log_rom.sv
rtl/monitor/nnq_snr_sum.sv
rtl/monitor/nnq_snr_engine.sv
rtl/monitor/nnq_snr_est.sv
dv/unit/monitor/nnq_snr_est_tb.sv
