[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top predecode_first lfe_rvc_expand.v lfe_predecode.v predecode_first.sv
prep -top predecode_first

[files]
lfe_defs.vh
lfe_rvc_expand.v
lfe_predecode.v
predecode_first.sv
