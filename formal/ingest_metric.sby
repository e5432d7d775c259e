# the ingest proof on the gf64 build at its own small size (GF(64), Z = 3, Nb up to 3), by
# k-induction of depth 6, with the covers of the gf32 job
# The W2 row is cut free, so the proof holds for whatever row W2 forms and does not cover
# its arithmetic. The slot memories are mapped to flops, and bitwuzla is used because
# yices had not finished the induction after 400 s.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top fk_ingest_formal fk_cfg_formal_metric_pkg.sv fk_pkg.sv fk_ram_1p.sv fk_ingest_gf_scale.sv fk_ingest_bit_store.sv fk_ingest_metric_store.sv fk_ingest.sv fk_ingest_formal.sv
prep -top fk_ingest_formal
cutpoint w:u_ingest.g_metric.u_store.llr_y_w2
memory_map

[files]
formal/fk_cfg_formal_metric_pkg.sv
rtl/fk_pkg.sv
rtl/wrap/fk_ram_1p.sv
rtl/fk_ingest_gf_scale.sv
rtl/fk_ingest_bit_store.sv
rtl/fk_ingest_metric_store.sv
rtl/fk_ingest.sv
formal/fk_ingest_formal.sv
