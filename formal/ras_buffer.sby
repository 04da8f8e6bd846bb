[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_verilog -formal lfe_ras_apply.v lfe_ras_find.v lfe_ras.v ras_buffer.sv
chparam -set BLOCKS 5 -set ENTRIES 16 ras_buffer
prep -top ras_buffer

[files]
lfe_defs.vh
lfe_ras_apply.v
lfe_ras_find.v
lfe_ras.v
ras_buffer.sv
