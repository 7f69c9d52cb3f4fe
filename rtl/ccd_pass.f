// Report ingest and the pass
rtl/ccd_pkg.sv
-f rtl/ccd_common.f
rtl/pass/ccd_pass_pkg.sv
rtl/pass/ccd_ingest_update.sv
rtl/pass/ccd_ingest_promote.sv
rtl/pass/ccd_ingest_demand.sv
rtl/pass/ccd_report_ingest.sv
rtl/pass/ccd_sla_region.sv
rtl/pass/ccd_sla_buckets.sv
rtl/pass/ccd_sla_engine.sv
