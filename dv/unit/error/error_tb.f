rtl/nnq_pkg.sv
-f rtl/error/error.f
dv/unit/error/nnq_error_tb.sv
