rtl/nnq_pkg.sv
-f rtl/tap_update/tap_update.f
dv/unit/tap_update/nnq_tap_update_tb.sv
