# full proof by k-induction of depth 4, and covers of a whole frame, of slot reuse and of a
# first-touch read of a symbol from the last beat
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30
timeout 300

[engines]
smtbmc yices

[script]
read_slang --top fk_ingest_formal fk_cfg_formal_pkg.sv fk_pkg.sv fk_ingest_gf_scale.sv fk_ingest_bit_store.sv fk_ingest_metric_store.sv fk_ingest.sv fk_ingest_formal.sv
prep -top fk_ingest_formal

[files]
formal/fk_cfg_formal_pkg.sv
rtl/fk_pkg.sv
rtl/fk_ingest_gf_scale.sv
rtl/fk_ingest_bit_store.sv
rtl/fk_ingest_metric_store.sv
rtl/fk_ingest.sv
formal/fk_ingest_formal.sv
