rtl/pkg/cup_pkg.sv
rtl/ingest/cup_ingest.sv
dv/ingest/tb_ingest.sv
