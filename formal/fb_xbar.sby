# fb_xbar at its full size with a fixed route pattern: source 2 forked to
# destinations 5, 16 and 38, source 17 to 0 and 39, source 31 to 27 alone;
# each branch gets every token of its source once and in order, a fork retires
# only when every branch has it, and a source waits at most one cycle while
# all its branches are ready
# prove is a full proof (abc pdr, unbounded); cover searches to depth 12
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS -I . fb_pkg.sv fb_xbar.sv fb_xbar_props.sv --top fb_xbar_props
prep -top fb_xbar_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/cluster/fb_xbar.sv
formal/fb_xbar_props.sv
