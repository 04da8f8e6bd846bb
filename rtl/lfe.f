+incdir+.
lfe_ram_1rw.v
lfe_npc.v
lfe_ftq.v
lfe_fseq.v
lfe_itlb.v
lfe_icache_fill.v
lfe_icache.v
lfe_rvc_expand.v
lfe_predecode.v
lfe_decode_lane.v
lfe_decode.v
lfe_uopq.v
lfe_regs.v
lfe_top.v
