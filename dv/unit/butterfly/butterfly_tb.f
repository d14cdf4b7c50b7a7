rtl/nnq_pkg.sv
rtl/butterfly/nnq_bf_csa.sv
rtl/butterfly/nnq_bf_tree.sv
rtl/butterfly/nnq_bf_slice.sv
rtl/butterfly/nnq_butterfly.sv
dv/unit/butterfly/nnq_butterfly_tb.sv
