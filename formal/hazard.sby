# full proof by k-induction of depth 12, and covers of the tightest allowed spacing
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30
timeout 120

[engines]
smtbmc yices

[script]
read_slang --top fk_hazard_formal fk_cfg_formal_pkg.sv fk_pkg.sv fk_seq_issue.sv fk_desc_pipe.sv fk_hazard_formal.sv
prep -top fk_hazard_formal

[files]
formal/fk_cfg_formal_pkg.sv
rtl/fk_pkg.sv
rtl/fk_seq_issue.sv
rtl/fk_desc_pipe.sv
formal/fk_hazard_formal.sv
