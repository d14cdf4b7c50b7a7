rtl/supervisor/nnq_sup_tree.sv
rtl/supervisor/nnq_sup_norm.sv
rtl/supervisor/nnq_sup_beat.sv
rtl/supervisor/nnq_sup_accum.sv
rtl/supervisor/nnq_sup_energy.sv
rtl/supervisor/nnq_sup_metrics.sv
rtl/supervisor/nnq_sup_taps.sv
rtl/supervisor/nnq_sup_ratio.sv
rtl/supervisor/nnq_sup_quot.sv
rtl/supervisor/nnq_sup_disp.sv
rtl/supervisor/nnq_sup_grid.sv
rtl/supervisor/nnq_sup_fsm.sv
rtl/supervisor/nnq_supervisor.sv
