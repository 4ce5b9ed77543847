[gold]
read_slang @ROOT@/rtl/pkg/fb_pkg.sv @GOLD@
prep -top fb_fp32_minmax

[gate]
read_slang @ROOT@/rtl/pkg/fb_pkg.sv @GATE@
prep -top fb_fp32_minmax

# the keys and the compare differ by design; the proof runs from the ports
[match fb_fp32_minmax]
gold-nomatch a_greater
gate-nomatch a_greater
gold-nomatch key_a
gate-nomatch key_a
gold-nomatch key_b
gate-nomatch key_b
gold-nomatch nan_a
gate-nomatch nan_a
gold-nomatch nan_b
gate-nomatch nan_b

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
