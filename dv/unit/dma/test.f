+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_skid.sv
rtl/models/fb_ram_rob.sv
rtl/dma/fb_dma_pkg.sv
rtl/models/fb_ram_stage.sv
rtl/models/fb_ram_baddr.sv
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
rtl/cluster/fb_cluster_tables.sv
dv/unit/dma/tb_dma.sv
