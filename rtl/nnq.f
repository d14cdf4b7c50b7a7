rtl/nnq_pkg.sv
rtl/common/nnq_reset_sync.sv
-f rtl/regs/regs.f
-f rtl/ingest/ingest.f
-f rtl/butterfly/butterfly.f
-f rtl/monitor/monitor.f
-f rtl/timing/timing.f
-f rtl/error/error.f
-f rtl/tap_update/tap_update.f
-f rtl/supervisor/supervisor.f
-f rtl/carrier/carrier.f
-f rtl/decision/decision.f
rtl/nnq_top.sv
