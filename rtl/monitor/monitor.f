rtl/monitor/nnq_snr_log_rom.sv
rtl/monitor/nnq_snr_sum.sv
rtl/monitor/nnq_snr_engine.sv
rtl/monitor/nnq_snr_est.sv
rtl/monitor/nnq_prbs_check.sv
