yosys -import

# The glue of a unit laid out by parts. Each part instance is removed and its pins become
# ports of the glue, outputs for the part's inputs and inputs for its outputs, so that the
# glue is timed with the same port budget as a part.
set top $::env(LFE_GLUE_TOP)
set parts $::env(LFE_GLUE_PARTS)

foreach lib $::env(LFE_GLUE_LIBS) {
  read_liberty -lib $lib
}
read_verilog -lib -I$::env(LFE_GLUE_RTL) {*}[lmap part $parts {file join $::env(LFE_GLUE_RTL) $part.v}]
read_verilog $::env(LFE_GLUE_IN)
hierarchy -top $top

# PARTS TO PORTS
expose -evert -sep __ {*}[lmap part $parts {string cat $top/t:$part}]
delete -port $top/w:*__clk
opt_clean -purge

# The flow takes no assign statements, so a port that another port or a constant drives gets
# a buffer or a tie cell.
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y
opt_clean -purge

yosys rename $top $::env(LFE_GLUE_NAME)
tee -q -o $::env(LFE_GLUE_STAT) stat
write_verilog -noattr $::env(LFE_GLUE_OUT)
