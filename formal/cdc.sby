# =============================================================================
# cdc.sby : compensator staging, swap, stream and engine rules
# =============================================================================

[tasks]
owner  prove_task
swap   prove_task
blocks prove_task
count  prove_task
engine prove_task
cover

[options]
prove_task: mode prove
timeout 300
count:      depth 4
cover:      mode cover
cover:      depth 64

[engines]
owner:  abc pdr
swap:   abc pdr
blocks: abc pdr
engine: abc pdr
count:  smtbmc yices
cover:  smtbmc yices

[script]
owner:  read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -D NNQ_CDC_FORMAL_OWNER -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
swap:   read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -D NNQ_CDC_FORMAL_SWAP -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
blocks: read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -D NNQ_CDC_FORMAL_BLOCKS -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
count:  read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -D NNQ_CDC_FORMAL_COUNT -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
engine: read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -D NNQ_CDC_FORMAL_ENGINE -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
cover:  read_slang --keep-hierarchy -D NNQ_CDC_BUILD=NNQ_CDC_CFG_REDUCED -f rtl/cdc/cdc.f nnq_cdc_formal.sv --top nnq_cdc_top
hierarchy -top nnq_cdc_top
cutpoint nnq_cdc_framer*/t:$dff nnq_cdc_split*/t:$dff nnq_cdc_fft_stage*/t:$dff nnq_cdc_mult*/t:$dff
cutpoint nnq_cdc_ifft_stage*/t:$dff nnq_cdc_combine*/t:$dff nnq_cdc_output*/t:$dff nnq_cdc_engine*/t:$dff
cutpoint t:nnq_cdc_monitor*
hierarchy -top nnq_cdc_top
prep -flatten -top nnq_cdc_top

[files]
rtl ../rtl
nnq_cdc_formal.sv
