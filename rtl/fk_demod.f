rtl/fk_dm_pkg.sv
rtl/wrap/fk_reset_sync.sv
rtl/wrap/fk_ram_1r1w.sv
rtl/fk_event_counter.sv
rtl/fk_dm_regs.sv
rtl/fk_dm_ctrl.sv
rtl/fk_dm_front.sv
rtl/fk_dm_detect.sv
rtl/fk_dm_timing.sv
rtl/fk_dm_carrier.sv
rtl/fk_dm_corr.sv
rtl/fk_dm_cordic.sv
rtl/fk_dm_divider.sv
rtl/fk_dm_decide.sv
rtl/fk_dm_out.sv
rtl/fk_demod.sv
