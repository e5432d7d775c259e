# full proof by k-induction of depth 8, and covers of a full buffer and of both kinds of
# stand-in; formal package: 16 rows (beats of 3 words), 4 buffer slots of 4 words, bursts of
# up to 6 symbols, symbols 22 cycles apart or more; the covers run with zero rows and symbols
# at the fastest pace
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 110
prove: timeout 300
cover: timeout 300

[engines]
smtbmc yices

[script]
prove: read_slang --top fk_dm_out_formal fk_dm_pkg.sv fk_ram_1r1w.sv fk_dm_out.sv fk_dm_out_formal.sv
cover: read_slang -G ZERO_ROWS=1 -G FAST_PACE=1 --top fk_dm_out_formal fk_dm_pkg.sv fk_ram_1r1w.sv fk_dm_out.sv fk_dm_out_formal.sv
prep -top fk_dm_out_formal

[files]
fk_dm_pkg.sv $FORMAL_DM_PKG
rtl/wrap/fk_ram_1r1w.sv
rtl/fk_dm_out.sv
formal/fk_dm_out_formal.sv
