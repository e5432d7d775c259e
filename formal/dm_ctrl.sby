# full proof by k-induction of depth 6, and covers of the three ends of a burst; formal
# package: 4 chips a symbol, bursts of up to 6 symbols, a repetition slack of 1, and reset
# values R = 5 and K_det = P = K_a = 1; the covers write CTRL.ENABLE alone
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 55
prove: timeout 300
cover: timeout 300

[engines]
smtbmc yices

[script]
prove: read_slang --top fk_dm_ctrl_formal fk_dm_pkg.sv fk_event_counter.sv fk_dm_regs.sv fk_dm_ctrl.sv fk_dm_ctrl_formal.sv
cover: read_slang -G ENABLE_ONLY=1 --top fk_dm_ctrl_formal fk_dm_pkg.sv fk_event_counter.sv fk_dm_regs.sv fk_dm_ctrl.sv fk_dm_ctrl_formal.sv
prep -top fk_dm_ctrl_formal

[files]
fk_dm_pkg.sv $FORMAL_DM_PKG
rtl/fk_event_counter.sv
rtl/fk_dm_regs.sv
rtl/fk_dm_ctrl.sv
formal/fk_dm_ctrl_formal.sv
