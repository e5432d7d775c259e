rtl/check/fk_stream_check.sv
rtl/check/fk_seq_check.sv
rtl/check/fk_ingest_check.sv
rtl/check/fk_cn_unit_check.sv
rtl/check/fk_vn_lane_check.sv
rtl/check/fk_llr_update_check.sv
rtl/check/fk_term_out_check.sv
rtl/check/fk_hazard_order_check.sv
rtl/check/fk_ingest_order_check.sv
rtl/check/fk_out_order_check.sv
rtl/check/fk_nbldpc_cover.sv
rtl/check/fk_cn_unit_cover.sv
rtl/check/fk_term_valid_cover.sv
rtl/check/fk_nbldpc_check.sv
