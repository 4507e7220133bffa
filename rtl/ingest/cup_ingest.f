rtl/ingest/cup_ingest.sv
