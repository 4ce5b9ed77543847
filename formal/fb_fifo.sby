# fb_fifo at DEPTH 1 to 4: two marked words keep value and order, exact
# ready and valid, flush empties
# prove tasks are full proofs (abc pdr, unbounded); cover tasks search to depth 20
[tasks]
prove_d1 prove d1
prove_d2 prove d2
prove_d3 prove d3
prove_d4 prove d4
cover_d4 cover d4

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 1500

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1: read_slang -DFORMAL -DSYNTHESIS -I . -G DEPTH=1 fb_fifo.sv fb_fifo_props.sv --top fb_fifo_props
d2: read_slang -DFORMAL -DSYNTHESIS -I . -G DEPTH=2 fb_fifo.sv fb_fifo_props.sv --top fb_fifo_props
d3: read_slang -DFORMAL -DSYNTHESIS -I . -G DEPTH=3 fb_fifo.sv fb_fifo_props.sv --top fb_fifo_props
d4: read_slang -DFORMAL -DSYNTHESIS -I . -G DEPTH=4 fb_fifo.sv fb_fifo_props.sv --top fb_fifo_props
prep -top fb_fifo_props
memory_map

[files]
rtl/include/fb_assert.svh
rtl/common/fb_fifo.sv
formal/fb_fifo_props.sv
