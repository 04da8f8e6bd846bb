+incdir+.
lfe_ram_1rw.v
lfe_tage_hash.v
lfe_tage_train.v
lfe_tage.v
lfe_bank_arb.v
lfe_itt.v
lfe_btb_update.v
lfe_btb.v
lfe_ras_find.v
lfe_ras_acts.v
lfe_ras_apply.v
lfe_ras.v
lfe_hist.v
lfe_npc_p1.v
lfe_npc_trn.v
lfe_npc_p0.v
lfe_npc_learn.v
lfe_npc_ring.v
lfe_npc_acts.v
lfe_npc_ftq.v
lfe_ubtb.v
lfe_npc.v
lfe_ftq.v
lfe_fseq.v
lfe_itlb.v
lfe_pfetch.v
lfe_icache_fill.v
lfe_icache.v
lfe_rvc_expand.v
lfe_predecode.v
lfe_decode_lane.v
lfe_decode.v
lfe_uopq.v
lfe_tcache_lookup.v
lfe_tcache_select.v
lfe_tcache_write.v
lfe_tcache_read.v
lfe_tcache_probe.v
lfe_tcache.v
lfe_tfill_lane.v
lfe_tfill_queue.v
lfe_tfill.v
lfe_regs.v
lfe_top.v
