rtl/butterfly/nnq_bf_csa.sv
rtl/butterfly/nnq_bf_tree.sv
rtl/butterfly/nnq_bf_slice.sv
rtl/butterfly/nnq_butterfly.sv
