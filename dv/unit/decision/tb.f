rtl/nnq_pkg.sv
rtl/decision/nnq_decision.sv
dv/unit/decision/nnq_decision_tb.sv
