[options]
timeout 900
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL cup_pkg.sv cup_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest

[files]
src/cup_pkg.sv
src/cup_ingest.sv
src/fv_ingest.sv
