# =============================================================================
# supervisor.sby : supervisor recovery rules, proofs and reachability
# =============================================================================

[tasks]
prove
prove_window
cover160

[options]
prove:        mode prove
prove_window: mode prove
cover160:     mode cover
cover160:     depth 160
prove:        timeout 300
prove_window: timeout 600
cover160:     timeout 1800

[engines]
prove:        abc pdr
prove_window: abc pdr
cover160:     smtbmc bitwuzla

[script]
prove:        read_slang --keep-hierarchy rtl/nnq_pkg.sv -f rtl/supervisor/supervisor.f nnq_sup_formal.sv --top nnq_sup_formal
prove_window: read_slang --keep-hierarchy -D NNQ_FORMAL_WINDOW rtl/nnq_pkg.sv -f rtl/supervisor/supervisor.f nnq_sup_formal.sv --top nnq_sup_formal
cover160:     read_slang --keep-hierarchy rtl/nnq_pkg.sv -f rtl/supervisor/supervisor.f nnq_sup_formal.sv --top nnq_sup_formal
hierarchy -top nnq_sup_formal
cutpoint t:nnq_sup_beat* t:nnq_sup_taps* t:nnq_sup_ratio* t:nnq_sup_quot* t:nnq_sup_disp* t:nnq_sup_grid*
hierarchy -top nnq_sup_formal
prep -flatten -top nnq_sup_formal

[files]
rtl ../rtl
nnq_sup_formal.sv
