rtl/cfg/fk_cfg_gf64_pkg.sv
rtl/fk_pkg.sv
rtl/wrap/fk_reset_sync.sv
rtl/wrap/fk_ram_1r1w.sv
rtl/wrap/fk_ram_1p.sv
rtl/fk_desc_pipe.sv
rtl/fk_event_counter.sv
rtl/fk_seq_regs.sv
rtl/fk_seq_issue.sv
rtl/fk_seq.sv
rtl/fk_ingest_gf_scale.sv
rtl/fk_ingest_bit_store.sv
rtl/fk_ingest_metric_store.sv
rtl/fk_ingest.sv
rtl/fk_min_find.sv
rtl/fk_min_select.sv
rtl/fk_xor_permute.sv
rtl/fk_c2v_recover.sv
rtl/fk_vn_lane.sv
rtl/fk_cn_store.sv
rtl/fk_cn_two_min.sv
rtl/fk_cn_lmin.sv
rtl/fk_cn_compress.sv
rtl/fk_cn_unit.sv
rtl/fk_llr_bank.sv
rtl/fk_llr_update.sv
rtl/fk_term_valid.sv
rtl/fk_hard_decision.sv
rtl/fk_decision_store.sv
rtl/fk_out_stream.sv
rtl/fk_term_out.sv
rtl/fk_nbldpc.sv
