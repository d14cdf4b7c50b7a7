dv/cover/nnq_top_cover.sv
dv/cover/nnq_apb_cover.sv
dv/cover/nnq_sup_cover.sv
dv/cover/nnq_tap_cover.sv
dv/cover/nnq_ingest_cover.sv
dv/cover/nnq_lane_cover.sv
dv/cover/nnq_timing_cover.sv
dv/cover/nnq_prbs_cover.sv
dv/cover/nnq_prbs_limit_cover.sv
dv/cover/nnq_cover_bind.sv
