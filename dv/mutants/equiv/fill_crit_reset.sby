# Reset value of the fill buffers' critical-half register (crit_reg), proved unobservable without
# a bound. Every register but crit_reg, busy_reg and ar_wait_reg is cut open and shared by the
# original (gold) and the planted fault (gate), and its next value is compared. The nets that
# carry busy_reg into the lookup and allocation logic are compared and then shared as well. The
# three kept registers start at zero in both copies, which covers every start state, because
# the copies differ only after a reset.
# Undefined values of the text are taken as zero in both copies.

[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -sv -I gold gold/lfe_icache_fill.v
prep -top lfe_icache_fill
memory_map
opt_clean
dffunmap
rename lfe_icache_fill gold
expose -evert-dff gold/t:$dff gold/w:crit_reg gold/w:busy_reg gold/w:ar_wait_reg %u %u %ci1 gold/t:$dff %i %d
expose -cut gold/w:live gold/w:inval_match gold/w:reclaim gold/w:alloc_id
design -stash gold

read_verilog -sv -I gate gate/lfe_icache_fill.v
prep -top lfe_icache_fill
memory_map
opt_clean
dffunmap
rename lfe_icache_fill gate
expose -evert-dff gate/t:$dff gate/w:crit_reg gate/w:busy_reg gate/w:ar_wait_reg %u %u %ci1 gate/t:$dff %i %d
expose -cut gate/w:live gate/w:inval_match gate/w:reclaim gate/w:alloc_id
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
select -assert-count 6 t:$dff

[files]
gold gold
gate gate
