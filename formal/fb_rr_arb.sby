# fb_rr_arb at N = 4 and 9: one-hot grant, only to requesters, a grant whenever
# there is a request, and a held request granted before N grants are taken
# prove tasks are full proofs (abc pdr, unbounded); cover tasks search to depth 24
[tasks]
prove_n4 prove n4
prove_n9 prove n9
cover_n4 cover n4
cover_n9 cover n9

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n4: read_slang -DFORMAL -DSYNTHESIS -I . -G N=4 fb_rr_arb.sv fb_rr_arb_props.sv --top fb_rr_arb_props
n9: read_slang -DFORMAL -DSYNTHESIS -I . -G N=9 fb_rr_arb.sv fb_rr_arb_props.sv --top fb_rr_arb_props
prep -top fb_rr_arb_props

[files]
rtl/include/fb_assert.svh
rtl/common/fb_rr_arb.sv
formal/fb_rr_arb_props.sv
