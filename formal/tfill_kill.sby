[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_verilog -formal lfe_tfill_lane.v lfe_tfill_queue.v lfe_tfill.v tfill_kill.sv
prep -top tfill_kill

[files]
lfe_defs.vh
lfe_hist_hash.vh
lfe_tfill_lane.v
lfe_tfill_queue.v
lfe_tfill.v
tfill_kill.sv
