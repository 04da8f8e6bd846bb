[options]
mode bmc
depth 5

[engines]
smtbmc --nopresat bitwuzla

[script]
read_verilog -formal lfe_ras_apply.v lfe_ras_find.v lfe_ras.v ras_repair.sv
prep -top ras_repair

[files]
lfe_defs.vh
lfe_ras_apply.v
lfe_ras_find.v
lfe_ras.v
ras_repair.sv
