[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcache_inval lfe_ram_1rw.v lfe_tcache_lookup.v lfe_tcache_select.v lfe_tcache_write.v lfe_tcache_read.v lfe_tcache_probe.v lfe_tcache.v tcache_inval.sv
prep -top tcache_inval
cutpoint w:dut.u_probe.p1_cand_0 w:dut.u_probe.p1_cand_1 w:dut.u_probe.p1_better
cutpoint w:dut.u_probe.p1_set w:dut.u_probe.p1_first w:dut.u_probe.p1_stale
cutpoint w:dut.u_probe.p0_fresh w:dut.u_probe.p0_dropped
cutpoint w:dut.u_probe_b.p1_cand_0 w:dut.u_probe_b.p1_cand_1 w:dut.u_probe_b.p1_better
cutpoint w:dut.u_probe_b.p1_set w:dut.u_probe_b.p1_first w:dut.u_probe_b.p1_stale
cutpoint w:dut.u_probe_b.p0_fresh w:dut.u_probe_b.p0_dropped
cutpoint w:dut.u_write.way_choice w:dut.u_write.name_any
opt_clean

[files]
lfe_defs.vh
lfe_tcache_desc.vh
lfe_ram_1rw.v
lfe_tcache_lookup.v
lfe_tcache_select.v
lfe_tcache_write.v
lfe_tcache_read.v
lfe_tcache_probe.v
lfe_tcache.v
trace_marks.svh
tcache_inval.sv
