# one ring hop (an injecting stop, a link and a stop that passes the lane on
# or ejects it) at full token width: two marked tokens keep value and order,
# nothing appears that was not sent, at most six tokens are held, and a held
# token is offered at the output within two cycles
# prove tasks are full proofs (abc pdr, unbounded); cover searches to depth 20
[tasks]
prove_pass prove pass
prove_eject prove eject
cover_pass cover pass

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
pass: read_slang -DFORMAL -DSYNTHESIS -I . -G EJECT=0 fb_pkg.sv fb_fifo.sv fb_ring_link.sv fb_ring_stop.sv fb_ring_props.sv --top fb_ring_props
eject: read_slang -DFORMAL -DSYNTHESIS -I . -G EJECT=1 fb_pkg.sv fb_fifo.sv fb_ring_link.sv fb_ring_stop.sv fb_ring_props.sv --top fb_ring_props
prep -top fb_ring_props
memory_map

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/cluster/fb_ring_link.sv
rtl/cluster/fb_ring_stop.sv
formal/fb_ring_props.sv
