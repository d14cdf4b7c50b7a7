rtl/nnq_pkg.sv
rtl/common/nnq_reset_sync.sv
rtl/common/nnq_apb_slave.sv
rtl/cdc/nnq_cdc_sin_pkg.sv
rtl/cdc/nnq_cdc_pkg.sv
rtl/cdc/nnq_cdc_regs.sv
rtl/cdc/nnq_cdc_framer.sv
rtl/cdc/nnq_cdc_split.sv
rtl/cdc/nnq_cdc_fft_stage.sv
rtl/cdc/nnq_cdc_fft.sv
rtl/cdc/nnq_cdc_engine.sv
rtl/cdc/nnq_cdc_bank.sv
rtl/cdc/nnq_cdc_mult_slice.sv
rtl/cdc/nnq_cdc_mult.sv
rtl/cdc/nnq_cdc_monitor_slice.sv
rtl/cdc/nnq_cdc_monitor.sv
rtl/cdc/nnq_cdc_ifft_stage.sv
rtl/cdc/nnq_cdc_combine_slice.sv
rtl/cdc/nnq_cdc_combine.sv
rtl/cdc/nnq_cdc_ifft.sv
rtl/cdc/nnq_cdc_output.sv
rtl/cdc/nnq_cdc_top.sv
