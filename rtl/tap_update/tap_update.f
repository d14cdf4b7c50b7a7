rtl/tap_update/nnq_grad_select.sv
rtl/tap_update/nnq_grad_slice.sv
rtl/tap_update/nnq_tap_filter.sv
rtl/tap_update/nnq_tap_bank.sv
rtl/tap_update/nnq_tap_update.sv
