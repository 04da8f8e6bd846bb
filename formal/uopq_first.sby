[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top uopq_first lfe_uopq.v uopq_first.sv
prep -top uopq_first

[files]
lfe_defs.vh
lfe_uopq.v
uopq_first.sv
