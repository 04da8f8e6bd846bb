[options]
mode bmc
depth 7

[engines]
smtbmc --keep-going bitwuzla

[script]
read_slang --top fetch_redirect free_value.sv ram_free.sv lfe_fseq.v lfe_itlb.v lfe_pfetch.v lfe_icache_fill.v lfe_icache.v fetch_redirect.sv
# The reader gives a static function variable or loop variable that several blocks assign one
# net with a driver per block, which later joins their drivers. Nothing but those copies reads
# the net, so it is removed and the netlist checked.
delete w:u_itlb.vpn_covers.*
check -assert
prep -top fetch_redirect
cutpoint -blackbox
opt_clean

[files]
lfe_defs.vh
free_value.sv
ram_free.sv
lfe_fseq.v
lfe_itlb.v
lfe_pfetch.v
lfe_icache_fill.v
lfe_icache.v
fetch_redirect.sv
