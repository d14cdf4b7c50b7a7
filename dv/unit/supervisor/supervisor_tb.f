rtl/nnq_pkg.sv
rtl/butterfly/nnq_bf_csa.sv
-f rtl/supervisor/supervisor.f
dv/unit/supervisor/nnq_supervisor_tb.sv
