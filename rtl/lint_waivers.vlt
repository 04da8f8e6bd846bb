`verilator_config
// The prefetch read port of the FTQ has no consumer until I-cache prefetch is built.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'pf_*"
// The training read-out index is for the BTB and TAGE training stage, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'trn_idx'"
// The trace-source sideband of a decoded group feeds the trace fill unit, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'pd_src_*"
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'pd_unfit'"
// The chicken bit turns off the trace cache, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'tc_disable'"
