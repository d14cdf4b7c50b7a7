rtl/nnq_pkg.sv
rtl/ingest/nnq_skew_engine.sv
rtl/ingest/nnq_ingest_lane.sv
rtl/ingest/nnq_ingest.sv
dv/unit/ingest/nnq_ingest_tb.sv
