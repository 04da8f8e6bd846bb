// Binds the trace-cache and fill-unit checkers in the unit testbench, as in the design's binds,
// with the I-cache valid bits taken from the testbench's I-cache model.

bind lfe_tfill lfe_tfill_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_tfill_chk (
    .*,
    .queue_count(u_queue.count_reg)
);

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
    .ic_valid        (lfe_tcache_tb.ic_valid)
);
