[options]
mode bmc
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit 100000 --top npc_redirect free_value.sv ram_free.sv lfe_tage_hash.v lfe_tage_train.v lfe_tage.v lfe_bank_arb.v lfe_itt.v lfe_btb_update.v lfe_btb.v lfe_ras_find.v lfe_ras_acts.v lfe_ras_apply.v lfe_ras.v lfe_hist.v lfe_npc_p1.v lfe_npc_trn.v lfe_npc_p0.v lfe_npc_learn.v lfe_npc_ring.v lfe_npc_acts.v lfe_npc_ftq.v lfe_ubtb.v lfe_npc.v npc_redirect.sv
# The reader gives a static function variable or loop variable that several blocks assign one
# net with a driver per block, which later joins their drivers. Only logic that feeds those
# copies reads the net, so it is removed with that logic and the netlist checked.
delete w:dut.u_btb.t w:dut.u_btb.u_update.t w:dut.u_btb.u_update.w w:dut.u_hist.fold_bit.*
delete w:dut.u_p1.i w:dut.u_p1.j w:dut.u_p1.k w:dut.u_p1b.i w:dut.u_p1b.j w:dut.u_p1b.k w:dut.u_ras.p w:dut.u_ras.known.addr
opt_clean
check -assert
prep -top npc_redirect
cutpoint -blackbox
opt_clean

[files]
lfe_defs.vh
lfe_hist_hash.vh
lfe_ras_action.vh
lfe_fold.vh
free_value.sv
ram_free.sv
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
npc_redirect.sv
