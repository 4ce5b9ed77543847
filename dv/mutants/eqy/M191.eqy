[gold]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/cluster/fb_scanner_pkg.sv @ROOT@/rtl/cluster/fb_scanner_bv.sv @GOLD@
prep -top fb_scanner_emit
flatten
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

[gate]
read_slang -D SYNTHESIS -I @ROOT@/rtl/include @ROOT@/rtl/pkg/fb_pkg.sv @ROOT@/rtl/cluster/fb_scanner_pkg.sv @ROOT@/rtl/cluster/fb_scanner_bv.sv @GATE@
prep -top fb_scanner_emit
flatten
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w

# The held word's address differs in its top bit, which is written alike on every hold, so the
# hold is kept inside its partitions and proved from the reset state that sim writes back.
[match fb_scanner_emit]
gold-nomatch crd_word
gate-nomatch crd_word
gold-nomatch crd_hit
gate-nomatch crd_hit
gold-nomatch crd_held_addr_q
gate-nomatch crd_held_addr_q
gold-nomatch crd_held_valid_q
gate-nomatch crd_held_valid_q

[strategy sby]
use sby
depth 2
engine abc pdr
