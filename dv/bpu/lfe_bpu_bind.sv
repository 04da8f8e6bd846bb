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

bind lfe_tage lfe_bpu_tage_mon u_bpu_tage_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid_reg),
    .cond_valid   (req_cond_valid_reg),
    .cond_taken   (req_cond_taken_reg),
    .meta         (req_meta_reg),
    .push         (u_train.push),
    .drop         (trn_drop_event),
    .entry_we     (u_train.entry_we),
    .base_we      (u_train.base_we),
    .provider_next(u_train.provider_next),
    .base_next    (u_train.base_next)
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
