+incdir+..
lfe_npc_chk.sv
lfe_ftq_chk.sv
lfe_fseq_chk.sv
lfe_uopq_chk.sv
lfe_itlb_chk.sv
lfe_regs_chk.sv
lfe_icache_chk.sv
lfe_predecode_chk.sv
lfe_decode_chk.sv
lfe_bank_arb_chk.sv
lfe_btb_chk.sv
lfe_itt_chk.sv
lfe_ras_chk.sv
lfe_tage_chk.sv
lfe_tcache_chk.sv
lfe_tfill_chk.sv
lfe_obs_pkg.sv
lfe_obs.sv
lfe_obs_tfill.sv
lfe_obs_tcache.sv
lfe_binds.sv
