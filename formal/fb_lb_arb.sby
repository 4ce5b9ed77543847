# the level-buffer tile's port arbiter at its nine clients, a grant taken every
# cycle that has one: one access a cycle, only to a requesting client, an access
# whenever a client requests, and a client that keeps its request up waits at
# most eight cycles
# prove is a full proof (abc pdr, unbounded); cover searches to depth 24
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I . fb_pkg.sv fb_rr_arb.sv fb_lb_arb_props.sv --top fb_lb_arb_props
prep -top fb_lb_arb_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/common/fb_rr_arb.sv
formal/fb_lb_arb_props.sv
