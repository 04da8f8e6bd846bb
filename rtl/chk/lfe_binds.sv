// Binds every unit checker and the observation points into the design.
`include "lfe_defs.vh"

bind lfe_npc lfe_npc_chk u_npc_chk (.*);

bind lfe_ftq lfe_ftq_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_ftq_chk (
    .*
);

bind lfe_fseq lfe_fseq_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fetch_valid (fetch_valid),
    .fetch_ready (fetch_ready),
    .fetch_idx   (fetch_idx),
    .fetch2_valid(fetch2_valid),
    .fetch2_ready(fetch2_ready),
    .fetch2_idx  (fetch2_idx),
    .pair_disable(pair_disable),
    .be_flush    (be_flush),
    .rep_valid   (rep_valid),
    .bpu_wr_valid(bpu_wr_valid),
    .bpu_wr_ready(bpu_wr_ready),
    .bpu_wr_take (bpu_wr_take),
    .tlb_lk_valid(tlb_lk_valid),
    .ic_req_valid(ic_req_valid),
    .ic_req_ready(ic_req_ready),
    .ic_resp_valid(ic_resp_valid),
    .ic_resp_hit (ic_resp_hit),
    .ic_resp_err (ic_resp_err),
    .ic_resp_cancel(ic_resp_cancel),
    .kill_valid  (kill_valid),
    .kill_set    (kill_set),
    .kill_way    (kill_way),
    .fb_valid    (fb_valid),
    .fb_pop      (fb_pop),
    .fb_ftq_idx  (fb_ftq_idx),
    .fb_cont     (fb_cont),
    .fb_last     (fb_last),
    .fb_exc      (fb_exc),
    .fb_src_valid(fb_src_valid),
    .fb_src_set  (fb_src_set),
    .fb_src_way  (fb_src_way),
    .fb_unfit    (fb_unfit),
    .stop_reg    (stop_reg),
    .f1_valid_reg(f1_valid_reg),
    .fb_count_reg(fb_count_reg),
    .fb_push     (fb_push),
    .f1_idx_reg  (f1_idx_reg),
    .f1_cont_reg (f1_cont_reg),
    .push_last   (push_last),
    .push_exc    (push_exc),
    .f3_valid    (f3_valid),
    .uopq_free   (uopq_free),
    .tc_rd_valid (tc_rd_valid),
    .tc_rd_ok    (tc_rd_ok),
    .tc_rdb_valid(tc_rdb_valid),
    .tc_rdb_ok   (tc_rdb_ok),
    .trace_pd_valid(trace_pd_valid),
    .trace2_valid(trace2_valid),
    .trc_rdr_valid(trc_rdr_valid),
    .trc_pend_reg(trc_pend_reg),
    .trc2_pend_reg(trc2_pend_reg),
    .cont_reg    (cont_reg),
    .retry_reg   (retry_reg)
);

bind lfe_uopq lfe_uopq_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .be_flush   (be_flush),
    .in_valid   (in_valid),
    .trace_valid(trace_valid),
    .free_count (free_count),
    .m_uop_valid(m_uop_valid),
    .m_uop_ready(m_uop_ready),
    .m_uop_lane (m_uop_lane),
    .uop_count  (uop_count),
    .wr_pos     (wr_pos_reg),
    .rd_pos     (rd_pos_reg),
    .head_pos   (head_pos)
);

bind lfe_icache lfe_icache_chk u_icache_chk (
    .*,
    .fill_busy     (u_fill.busy_reg),
    .fill_stale    (u_fill.stale_reg),
    .fill_inst_cand(u_fill.inst_cand),
    .fill_line     (u_fill.line_reg),
    .fill_alloc_id (u_fill.alloc_id),
    .fill_inst_id  (u_fill.inst_id)
);

bind lfe_itlb lfe_itlb_chk u_itlb_chk (.*);

bind lfe_regs lfe_regs_chk u_regs_chk (.*);

bind lfe_predecode lfe_predecode_chk u_predecode_chk (.*);

// Decode is combinational, so its checkers take the clock of the top.
bind lfe_top lfe_decode_chk u_decode_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pd_valid (pd_valid),
    .pd_lane  (pd_lane),
    .uop_valid(uop_valid),
    .uop_lane (uop_lane)
);

bind lfe_top lfe_decode_chk u_trace_decode_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pd_valid (trace_pd_valid[`LFE_LANES-1:0]),
    .pd_lane  (trace_pd_lane[`LFE_LANES*`LFE_PDI_W-1:0]),
    .uop_valid(trace_uop_valid[`LFE_LANES-1:0]),
    .uop_lane (trace_uop_lane[`LFE_LANES*`LFE_UOP_W-1:0])
);

bind lfe_top lfe_decode_chk u_trace2_decode_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pd_valid (trace_pd_valid[`LFE_UOPQ_IN-1:`LFE_LANES]),
    .pd_lane  (trace_pd_lane[`LFE_UOPQ_IN*`LFE_PDI_W-1:`LFE_LANES*`LFE_PDI_W]),
    .uop_valid(trace_uop_valid[`LFE_UOPQ_IN-1:`LFE_LANES]),
    .uop_lane (trace_uop_lane[`LFE_UOPQ_IN*`LFE_UOP_W-1:`LFE_LANES*`LFE_UOP_W])
);

bind lfe_bank_arb lfe_bank_arb_chk u_bank_arb_chk (.*);

bind lfe_btb lfe_btb_chk u_btb_chk (.*);

bind lfe_itt lfe_itt_chk u_itt_chk (.*);

bind lfe_ras lfe_ras_chk u_ras_chk (.*);

bind lfe_tage lfe_tage_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_tage_chk (
    .*,
    .queue_count(u_train.count_reg)
);

bind lfe_tfill lfe_tfill_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_tfill_chk (
    .*,
    .queue_count(u_queue.count_reg)
);

// The trace cache's checker also reads the I-cache valid bits, through the top.
bind lfe_tcache lfe_tcache_chk u_tcache_chk (
    .*,
    .write_state     (u_write.state_reg),
    .write_line      (u_write.line_reg),
    .p0_fresh        (u_probe.u_lookup.p0_fresh_reg),
    .p0_match        (u_probe.u_lookup.match),
    .p0_pick         (u_probe.u_lookup.pick),
    .p0_prio         (u_probe.u_lookup.p0_prio_reg),
    .p1_first        (u_probe.p1_first),
    .p1b_first       (u_probe_b.p1_first),
    .touch_valid_reg (u_probe.touch_valid_reg),
    .touchb_valid_reg(u_probe_b.touch_valid_reg),
    .ic_valid        (lfe_top.u_icache.valid_reg)
);

bind lfe_top lfe_obs u_obs (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_redirect_valid    (s_redirect_valid),
    .s_redirect_ftq_valid(s_redirect_ftq_valid),
    .ghist_ring          (u_npc.ghist_ring_reg),
    .ghist_ptr           (u_npc.ghist_ptr_reg),
    .ras_top             (u_npc.u_ras.top_addr),
    .ras_depth           (u_npc.u_ras.top_depth),
    .trace_read          (tc_rd_valid),
    .trace_wr            (|trace_uop_valid),
    .trace_wr2           (trace2_valid),
    .trace_ftq_idx2      (trace2_idx),
    .decode_wr           (|uop_valid),
    .trace_group         (trace_uop_lane),
    .decode_group        (uop_lane),
    .trace_lanes         (trace_uop_valid),
    .decode_lanes        (uop_valid),
    .block_taken         (block_event),
    .block_taken2        (block2_event),
    .trace_hit           (tc_hit_event),
    .trace_partial       (tc_partial_event),
    .trace_hit2          (tc_hit2_event),
    .trace_partial2      (tc_partial2_event),
    .pair                (pair_event),
    .p1b_override        (p1b_override_event),
    .lk_conflict         (u_npc.lk_want && !tc_lk_ready),
    .train_yield         (u_npc.lk_want &&
                          !(u_npc.btb_lk_ready && u_npc.tage_lk_ready && u_npc.itt_lk_ready)),
    .rd_conflict         (rd_conflict_event),
    .override            (override_event),
    .decode_redirect     (dec_rdr_valid),
    .name_restart        (trc_rdr_valid),
    .tag_lookup          (tc_lk_valid),
    .tag_ready           (tc_lk_ready),
    .fetch_miss          (ic_resp_valid && !ic_resp_hit && !ic_resp_err),
    .itlb_wait           (itlb_lk_miss_event),
    .ftq_unfetched       (fetch_valid),
    .ftq_full            (ftq_wr_valid && !ftq_wr_ready),
    .train               (trn_valid),
    .train2              (trn2_valid),
    .btb_train_drop      (u_npc.u_btb.trn_drop_event),
    .btb_train_drop2     (u_npc.u_btb.trn2_drop_event),
    .tage_train_drop     (u_npc.u_tage.trn_drop_event),
    .tage_train_drop2    (u_npc.u_tage.trn2_drop_event)
);

// Cover points and clear checks on the ports of the fill unit and the trace cache.
bind lfe_tfill lfe_obs_tfill u_obs_tfill (
    .clk         (clk),
    .rst_n       (rst_n),
    .tc_disable  (tc_disable),
    .fence_clear (fence_clear),
    .fl_valid    (fl_valid),
    .fl_uop      (fl_uop),
    .fl_src_valid(fl_src_valid),
    .fl_src_set  (fl_src_set),
    .fl_src_way  (fl_src_way),
    .fl_unfit    (fl_unfit),
    .be_flush    (be_flush),
    .kill_valid  (kill_valid),
    .kill_set    (kill_set),
    .kill_way    (kill_way),
    .wr_valid    (wr_valid),
    .wr_ready    (wr_ready)
);

bind lfe_tcache lfe_obs_tcache u_obs_tcache (
    .clk        (clk),
    .rst_n      (rst_n),
    .tc_disable (tc_disable),
    .fence_clear(fence_clear),
    .lk_valid   (lk_valid),
    .lk_prio    (lk_prio),
    .rd_valid   (rd_valid),
    .rd_set     (rd_set),
    .rd_way     (rd_way),
    .rd_ok      (rd_ok),
    .wr_valid   (wr_valid),
    .wr_ready   (wr_ready),
    .chg_vec    (chg_vec),
    .fill_event (fill_event)
);
