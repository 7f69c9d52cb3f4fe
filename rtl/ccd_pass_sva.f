// Checkers of report ingest and the pass, bound from their own files
rtl/sva/ccd_report_ingest_sva.sv
rtl/sva/ccd_sla_engine_sva.sv
