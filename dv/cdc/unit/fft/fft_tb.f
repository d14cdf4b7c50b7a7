rtl/nnq_pkg.sv
rtl/cdc/nnq_cdc_sin_pkg.sv
rtl/cdc/nnq_cdc_pkg.sv
rtl/cdc/nnq_cdc_split.sv
rtl/cdc/nnq_cdc_fft_stage.sv
rtl/cdc/nnq_cdc_fft.sv
rtl/cdc/nnq_cdc_ifft_stage.sv
rtl/cdc/nnq_cdc_combine_slice.sv
rtl/cdc/nnq_cdc_combine.sv
rtl/cdc/nnq_cdc_ifft.sv
dv/cdc/unit/fft/nnq_cdc_fft_tb.sv
