rtl/dma/fb_dma_pkg.sv
rtl/dma/fb_dma_first.sv
rtl/dma/fb_dma_gather.sv
rtl/dma/fb_dma_rd_req.sv
rtl/dma/fb_dma_tags.sv
rtl/dma/fb_dma_rob.sv
rtl/dma/fb_dma_fill.sv
rtl/dma/fb_dma_wr_pick.sv
rtl/dma/fb_dma_wr_drain.sv
rtl/dma/fb_dma_wr_stage.sv
rtl/dma/fb_dma_wr_resp.sv
rtl/dma/fb_dma_wr.sv
rtl/dma/fb_dma.sv
