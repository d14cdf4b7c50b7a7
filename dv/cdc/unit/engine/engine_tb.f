rtl/cdc/nnq_cdc_sin_pkg.sv
rtl/cdc/nnq_cdc_pkg.sv
rtl/cdc/nnq_cdc_engine.sv
dv/cdc/unit/engine/nnq_cdc_engine_tb.sv
