# the read tag table and the reorder buffer at full size, wired as in the DMA,
# with at most four bursts in flight, granted on free tags and answered on
# their own tags in any order between tags: a watched stream's beats leave in
# grant order, each once, at the stream's destination; a release takes a
# finished burst of its class; a watched tag is not offered again while its
# burst runs
# a data stream's bursts belong to one job, and a job end purges exactly the
# streams with bursts of that job, as the read request state does
# prove is bounded (smtbmc bmc, depth 11 cycles from reset, the deepest that
# stays near five minutes of CPU time); cover searches to depth 12 and writes
# no traces, because a trace of the reorder buffer's RAM takes minutes
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 11
cover: mode cover
cover: depth 12
vcd off
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -I . -G TAGS_USED=4 fb_pkg.sv fb_dma_pkg.sv fb_ram_rob.sv fb_dma_first.sv fb_dma_tags.sv fb_dma_rob.sv fb_dma_read_props.sv --top fb_dma_read_props
prep -top fb_dma_read_props

[files]
rtl/include/fb_assert.svh
rtl/pkg/fb_pkg.sv
rtl/dma/fb_dma_pkg.sv
rtl/models/fb_ram_rob.sv
rtl/dma/fb_dma_first.sv
rtl/dma/fb_dma_tags.sv
rtl/dma/fb_dma_rob.sv
formal/fb_dma_read_props.sv
