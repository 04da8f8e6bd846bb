[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top tfill_kill lfe_tfill_lane.v lfe_tfill_queue.v lfe_tfill.v tfill_kill.sv
prep -top tfill_kill

[files]
lfe_defs.vh
lfe_hist_hash.vh
lfe_tfill_lane.v
lfe_tfill_queue.v
lfe_tfill.v
trace_marks.svh
tfill_kill.sv
