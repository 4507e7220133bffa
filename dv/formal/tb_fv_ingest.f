rtl/pkg/cup_pkg.sv
rtl/ingest/cup_ingest.sv
dv/formal/fv_ingest.sv
dv/formal/tb_fv_ingest.sv
