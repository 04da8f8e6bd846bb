`verilator_config
// The prefetch read port of the FTQ has no consumer until I-cache prefetch is built.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'pf_*"
// The training read-out index is for the BTB and TAGE training stage, which is not built yet.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'trn_idx'"
// TC_HITS and TC_PARTIAL count trace blocks written into the queue, not P1 selections.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'tc_lookup_*"
// The BPU already ignores the trace selection of a block whose lookup is suppressed.
lint_off -rule UNUSEDSIGNAL -file "*/lfe_top.v" -match "*'tc_suppress'"
