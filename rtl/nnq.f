rtl/nnq_pkg.sv
rtl/common/nnq_reset_sync.sv
rtl/regs/nnq_regs.sv
rtl/ingest/nnq_ingest.sv
rtl/butterfly/nnq_butterfly.sv
rtl/error/nnq_error.sv
rtl/tap_update/nnq_tap_update.sv
rtl/carrier/nnq_carrier.sv
rtl/decision/nnq_decision.sv
rtl/nnq_top.sv
