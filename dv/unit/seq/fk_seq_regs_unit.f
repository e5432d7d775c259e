rtl/cfg/fk_cfg_gf32_pkg.sv
rtl/fk_pkg.sv
rtl/wrap/fk_reset_sync.sv
rtl/fk_event_counter.sv
rtl/fk_seq_regs.sv
dv/unit/seq/fk_seq_regs_unit.sv
