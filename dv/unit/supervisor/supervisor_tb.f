rtl/nnq_pkg.sv
-f rtl/supervisor/supervisor.f
dv/unit/supervisor/nnq_supervisor_tb.sv
