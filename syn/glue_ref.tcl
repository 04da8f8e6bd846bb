yosys -import

# The equivalence reference of a glue. The parts of the RTL reference become ports by the
# same commands as in glue.tcl, so both designs have the same ports. The reference keeps its
# constants and assigns, because no layout reads it.
set top $::env(LFE_GLUE_TOP)
set parts $::env(LFE_GLUE_PARTS)

read_verilog -lib $::env(LFE_GLUE_BOXES)
read_verilog $::env(LFE_GLUE_IN)
hierarchy -top $top

# PARTS TO PORTS
expose -evert -sep __ {*}[lmap part $parts {string cat $top/t:$part}]
delete -port $top/w:*__clk
opt_clean -purge

yosys rename $top $::env(LFE_GLUE_NAME)
write_verilog -noattr $::env(LFE_GLUE_OUT)
