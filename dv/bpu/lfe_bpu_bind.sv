bind lfe_npc lfe_npc_chk u_npc_chk (.*);

bind lfe_ftq lfe_ftq_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_ftq_chk (.*);

bind lfe_tage lfe_bpu_lk_mon #(
    .UNIT(0)
) u_bpu_lk_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .lk_prio (lk_prio),
    .lk_ready(lk_ready),
    .drop    (trn_drop_event),
    .drop2   (trn2_drop_event)
);

bind lfe_tage lfe_bpu_tage_mon #(
    .DEPTH(QUEUE_DEPTH)
) u_bpu_tage_mon (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_valid       ({req2_valid_reg, req_valid_reg}),
    .cond_valid      ({req2_cond_valid_reg, req_cond_valid_reg}),
    .cond_taken      ({req2_cond_taken_reg, req_cond_taken_reg}),
    .cond_pred       ({req2_cond_pred_reg, req_cond_pred_reg}),
    .meta            ({req2_meta_reg, req_meta_reg}),
    .bank            ({trn2_bank, trn_bank}),
    .row             ({trn2_row, trn_row}),
    .base_row        ({trn2_base_row, trn_base_row}),
    .tag             ({trn2_tag, trn_tag}),
    .push            ({u_train.push2, u_train.push}),
    .drop            ({trn2_drop_event, trn_drop_event}),
    .pop             (u_train.pop),
    .entry_we        (u_train.up_entry_we),
    .useful_we       (u_train.up_useful_we),
    .useful_data     (u_train.up_useful_data),
    .provider_hot    (u_train.up_provider_hot),
    .provider_entry  (u_train.up_provider_entry),
    .alloc_entry     (u_train.up_alloc_entry),
    .base_we         (u_train.up_base_we),
    .base_data       (u_train.up_base_next),
    .head_bank       (head_bank),
    .head_row        (head_row),
    .head_base_row   (head_base_row),
    .head_entry_we   (head_entry_we),
    .head_entry_data (head_entry_data),
    .head_useful_we  (head_useful_we),
    .head_useful_data(head_useful_data),
    .head_base_we    (head_base_we),
    .head_base_data  (head_base_data)
);

bind lfe_itt lfe_bpu_lk_mon #(
    .UNIT(2)
) u_bpu_lk_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .lk_prio (lk_prio),
    .lk_ready(lk_ready),
    .drop    (1'b0),
    .drop2   (1'b0)
);

bind lfe_btb lfe_bpu_lk_mon #(
    .UNIT(1)
) u_bpu_lk_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .lk_prio (lk_prio),
    .lk_ready(lk_ready),
    .drop    (trn_drop_event),
    .drop2   (trn2_drop_event)
);

// The TAGE checker takes internal names, so only the full bind list connects it.
bind lfe_btb lfe_btb_chk u_btb_chk (.*);
bind lfe_itt lfe_itt_chk u_itt_chk (.*);
bind lfe_ras lfe_ras_chk u_ras_chk (.*);
bind lfe_bank_arb lfe_bank_arb_chk u_bank_arb_chk (.*);
