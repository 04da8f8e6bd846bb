bind lfe_icache lfe_icache_chk u_icache_chk (
    .*,
    .fill_busy(u_fill.busy_reg),
    .fill_stale(u_fill.stale_reg),
    .fill_inst_cand(u_fill.inst_cand),
    .fill_line(u_fill.line_reg),
    .fill_alloc_id(u_fill.alloc_id),
    .fill_inst_id(u_fill.inst_id)
);
