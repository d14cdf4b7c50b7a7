rtl/error/nnq_error.sv
