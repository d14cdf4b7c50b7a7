rtl/decision/nnq_decision.sv
