[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal lfe_ftq.v ftq_order.sv
prep -top ftq_order

[files]
lfe_defs.vh
lfe_hist_hash.vh
lfe_ras_action.vh
lfe_ftq.v
ftq_order.sv
