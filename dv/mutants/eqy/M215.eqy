[gold]
read_slang --unroll-limit=100000 -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/dma/fb_dma_pkg.sv @GOLD@
prep -top fb_dma_rd_req
flatten
select -set regs w:cmd_addr_q w:cmd_carry_q %ci1 t:$aldff %i
select -set cone @regs %ci1 %ci*:-$aldff @regs %u
delete @cone %n
expose w:cmd_addr_q w:cmd_carry_q
setundef -undriven -expose
opt_clean

[gate]
read_slang --unroll-limit=100000 -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/dma/fb_dma_pkg.sv @GATE@
prep -top fb_dma_rd_req
flatten
select -set regs w:cmd_addr_q w:cmd_carry_q %ci1 t:$aldff %i
select -set cone @regs %ci1 %ci*:-$aldff @regs %u
delete @cone %n
expose w:cmd_addr_q w:cmd_carry_q
setundef -undriven -expose
opt_clean

# The sum feeds only the command address and carry registers, so both sides are cut to the
# next-state logic of those registers, with every other signal a free input; the rest of the
# unit only reads them.
[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
