// Binds every unit checker and the observation points into the design.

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
    .be_flush    (be_flush),
    .rep_valid   (rep_valid),
    .tlb_lk_valid(tlb_lk_valid),
    .ic_req_valid(ic_req_valid),
    .ic_req_ready(ic_req_ready),
    .ic_resp_valid(ic_resp_valid),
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
    .push_exc    (push_exc)
);

bind lfe_uopq lfe_uopq_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .be_flush   (be_flush),
    .in_valid   (in_valid),
    .free_count (free_count),
    .m_uop_valid(m_uop_valid),
    .m_uop_ready(m_uop_ready),
    .m_uop_lane (m_uop_lane),
    .uop_count  (uop_count)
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

// Decode is combinational, so its checker takes the clock of the top.
bind lfe_top lfe_decode_chk u_decode_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .pd_valid (pd_valid),
    .pd_lane  (pd_lane),
    .uop_valid(uop_valid),
    .uop_lane (uop_lane)
);

bind lfe_top lfe_obs u_obs (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_redirect_valid    (s_redirect_valid),
    .s_redirect_ftq_valid(s_redirect_ftq_valid),
    .ghist_ring          (u_npc.ghist_ring_reg),
    .ghist_ptr           (u_npc.ghist_ptr_reg)
);
