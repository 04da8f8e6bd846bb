# Reset value of the FTQ's redirect pointer (rdr_ptr_reg), proved unobservable without a bound.
# Every register but rdr_ptr_reg and rdr_valid_reg is cut open and shared by the original
# (gold) and the planted fault (gate), and its next value is compared. rep_ptr is compared and
# then shared as well. The two kept registers start at zero in both copies, which covers every
# start state, because the copies differ only after a reset.
# Undefined values of the text are taken as zero in both copies.

[options]
mode prove
depth 3

[engines]
smtbmc

[script]
read_verilog -sv -I gold gold/lfe_ftq.v
prep -top lfe_ftq
memory_map
opt_clean
dffunmap
rename lfe_ftq gold
expose -evert-dff gold/t:$dff gold/w:rdr_ptr_reg gold/w:rdr_valid_reg %u %ci1 gold/t:$dff %i %d
expose -cut gold/w:rep_ptr
design -stash gold

read_verilog -sv -I gate gate/lfe_ftq.v
prep -top lfe_ftq
memory_map
opt_clean
dffunmap
rename lfe_ftq gate
expose -evert-dff gate/t:$dff gate/w:rdr_ptr_reg gate/w:rdr_valid_reg %u %ci1 gate/t:$dff %i %d
expose -cut gate/w:rep_ptr
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
select -assert-count 4 t:$dff

[files]
gold gold
gate gate
