rtl/check/fk_stream_check.sv
rtl/check/fk_dm_ctrl_check.sv
rtl/check/fk_dm_front_check.sv
rtl/check/fk_dm_detect_check.sv
rtl/check/fk_dm_timing_check.sv
rtl/check/fk_dm_carrier_check.sv
rtl/check/fk_dm_corr_check.sv
rtl/check/fk_dm_decide_check.sv
rtl/check/fk_dm_out_check.sv
rtl/check/fk_demod_check.sv
rtl/check/fk_demod_cover.sv
rtl/check/fk_dm_decide_cover.sv
rtl/check/fk_dm_detect_cover.sv
