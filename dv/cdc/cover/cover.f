dv/cdc/cover/coverage.vlt
dv/cdc/cover/nnq_cdc_top_cover.sv
dv/cdc/cover/nnq_cdc_engine_cover.sv
dv/cdc/cover/nnq_cdc_bank_cover.sv
dv/cdc/cover/nnq_cdc_mult_cover.sv
dv/cdc/cover/nnq_cdc_monitor_cover.sv
dv/cdc/cover/nnq_cdc_inverse_cover.sv
dv/cdc/cover/nnq_cdc_output_cover.sv
dv/cdc/cover/nnq_cdc_cover_bind.sv
