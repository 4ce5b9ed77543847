# the read request state and the read tag table at full size, wired as in the
# DMA, with job starts and ends, stream table entries in order from each
# cluster's port, gather rows and command reads from the inputs, responses on
# any held tag owing beats and deliveries to any requesting tag: each class
# and the watched stream stay within their caps, four tags stay free or held
# by urgent ring-entry reads, a granted tag is not held, every release frees a
# held and finished tag of the class it reports; the counters and the tag
# table agree with the harness's record of every burst, the strengthening
# invariants for a k-induction proof
# prove is bounded (smtbmc bmc, depth 8 cycles from reset, near five minutes
# of CPU time), because k-induction did not close; cover searches to depth 8
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8
vcd off
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang --unroll-limit=65536 -DFORMAL -DSYNTHESIS -I . fb_pkg.sv fb_dma_pkg.sv fb_rr_arb.sv fb_dma_first.sv fb_dma_rd_req.sv fb_dma_tags.sv fb_dma_rd_req_props.sv --top fb_dma_rd_req_props
prep -top fb_dma_rd_req_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/dma/fb_dma_pkg.sv
rtl/common/fb_rr_arb.sv
rtl/dma/fb_dma_first.sv
rtl/dma/fb_dma_rd_req.sv
rtl/dma/fb_dma_tags.sv
formal/fb_dma_rd_req_props.sv
