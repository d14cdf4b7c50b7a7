# =============================================================================
# tap_update.sby : no gradient lands in the cycle of an action
# =============================================================================

[tasks]
prove

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --keep-hierarchy rtl/nnq_pkg.sv -f rtl/tap_update/tap_update.f nnq_tap_update_formal.sv --top nnq_tap_update_formal
hierarchy -top nnq_tap_update_formal
cutpoint t:nnq_grad_select* t:nnq_grad_slice*
hierarchy -top nnq_tap_update_formal
prep -flatten -top nnq_tap_update_formal

[files]
rtl ../rtl
nnq_tap_update_formal.sv
