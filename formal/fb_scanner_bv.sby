# fb_scanner_bv at words of 8 bits and DIM up to 32: within a fiber the coordinates rise, and
# none is at or above DIM, whatever the mask words
# the prove task is a full proof (abc pdr, unbounded); the cover task searches to depth 24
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
read_slang -DFORMAL -DSYNTHESIS -I . fb_pkg.sv fb_scanner_bv.sv fb_scanner_bv_props.sv --top fb_scanner_bv_props
prep -top fb_scanner_bv_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/cluster/fb_scanner_bv.sv
formal/fb_scanner_bv_props.sv
