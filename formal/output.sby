# full proof by property-directed reachability, and a cover of two frames in the ring
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
prove: timeout 1200
cover: timeout 120

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top fk_out_formal fk_cfg_formal_pkg.sv fk_pkg.sv fk_out_stream.sv fk_out_formal.sv
prep -top fk_out_formal

[files]
formal/fk_cfg_formal_pkg.sv
rtl/fk_pkg.sv
rtl/fk_out_stream.sv
formal/fk_out_formal.sv
