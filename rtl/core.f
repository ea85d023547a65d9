+incdir+rtl/common
rtl/pkg/sme_pkg.sv
rtl/ecc/sme_ecc_pkg.sv
rtl/ins/sme_ins_pkg.sv
rtl/tss/sme_tss_pkg.sv
rtl/ecc/sme_secded_enc.sv
rtl/ecc/sme_secded_dec.sv
rtl/common/sme_ram_pkg.sv
rtl/common/sme_ram_1rw.sv
rtl/common/sme_ram_1r1w.sv
rtl/common/sme_ram_1rw_groups.sv
rtl/common/sme_ram_1r1w_groups.sv
rtl/common/sme_fifo.sv
rtl/common/sme_fifo_ram.sv
rtl/common/sme_rr_arb.sv
rtl/common/sme_rst_sync.sv
rtl/ecc/sme_ecc_log.sv
rtl/ecc/sme_ecc_evt_merge.sv
rtl/ecc/sme_ecc_report_merge.sv
rtl/csr/sme_csr_axi.sv
rtl/csr/sme_csr_regs.sv
rtl/csr/sme_csr_cmdq.sv
rtl/csr/sme_csr_evq.sv
rtl/csr/sme_csr_check.sv
rtl/csr/sme_csr_seq.sv
rtl/csr/sme_csr.sv
rtl/r2p/sme_r2p_field.sv
rtl/r2p/sme_r2p.sv
rtl/hash/sme_hash_way.sv
rtl/hash/sme_hash.sv
rtl/tss/sme_tss_wheel.sv
rtl/tss/sme_tss_bank.sv
rtl/tss/sme_tss_stash.sv
rtl/tss/sme_tss_match.sv
rtl/tss/sme_tss_probe.sv
rtl/tss/sme_tss_update.sv
rtl/tss/sme_tss_mnt.sv
rtl/tss/sme_tss_scrub.sv
rtl/tss/sme_tss_arb.sv
rtl/tss/sme_tss_report.sv
rtl/tss/sme_tss_ctrl.sv
rtl/tss/sme_tss.sv
rtl/pri/sme_pri_group.sv
rtl/pri/sme_pri.sv
rtl/act/sme_act_resolve.sv
rtl/act/sme_act_counter.sv
rtl/act/sme_act_maint.sv
rtl/act/sme_act_presence.sv
rtl/act/sme_act.sv
rtl/ins/sme_ins_order.sv
rtl/ins/sme_ins_tree.sv
rtl/ins/sme_ins_journal.sv
rtl/ins/sme_ins_mnt_client.sv
rtl/ins/sme_ins_choose.sv
rtl/ins/sme_ins_walk.sv
rtl/ins/sme_ins_search.sv
rtl/ins/sme_ins_place_shadow.sv
rtl/ins/sme_ins_place.sv
rtl/ins/sme_ins_retire.sv
rtl/ins/sme_ins_policy_args.sv
rtl/ins/sme_ins_policy_row.sv
rtl/ins/sme_ins_policy.sv
rtl/ins/sme_ins_cmd.sv
rtl/ins/sme_ins.sv
rtl/common/sme_ram_pingpong.sv
rtl/sad/sme_sad_pkg.sv
rtl/sad/sme_sad_hash.sv
rtl/sad/sme_sad_decode.sv
rtl/sad/sme_sad_bucket_stage.sv
rtl/sad/sme_sad_merge.sv
rtl/sad/sme_sad_path.sv
rtl/sad/sme_sad_lookup.sv
rtl/sad/sme_sad_mnt_read.sv
rtl/sad/sme_sad_mnt.sv
rtl/sad/sme_sad_scrub.sv
rtl/sad/sme_sad.sv
rtl/seq/sme_seq_pkg.sv
rtl/life/sme_life.sv
rtl/seq/sme_seq_compute.sv
rtl/seq/sme_seq_reach.sv
rtl/seq/sme_seq_event.sv
rtl/seq/sme_seq_ctrl.sv
rtl/seq/sme_seq_check.sv
rtl/seq/sme_seq_commit.sv
rtl/seq/sme_seq_answer.sv
rtl/seq/sme_seq_update.sv
rtl/seq/sme_seq.sv
rtl/seq/sme_seq_cmd.sv
rtl/top/sme_top.sv
