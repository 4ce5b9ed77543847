+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/dma/fb_dma_pkg.sv
rtl/cmd/fb_cmd_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/cluster/fb_merge_node.sv
rtl/models/fb_ram_rob.sv
rtl/dma/fb_dma_first.sv
rtl/dma/fb_dma_rd_req.sv
rtl/dma/fb_dma_tags.sv
rtl/dma/fb_dma_rob.sv
rtl/cluster/fb_xbar.sv
rtl/cluster/fb_ring_link.sv
rtl/cluster/fb_ring_stop.sv
rtl/cmd/fb_cmd_wdog.sv
rtl/cmd/fb_cmd_jobs.sv
rtl/cluster/fb_scanner_bv.sv
formal/fb_fifo_props.sv
formal/fb_rr_arb_props.sv
formal/fb_lb_arb_props.sv
formal/fb_merge_node_props.sv
formal/fb_dma_read_props.sv
formal/fb_xbar_props.sv
formal/fb_ring_props.sv
formal/fb_dma_rd_req_props.sv
formal/fb_cmd_jobs_props.sv
formal/fb_scanner_bv_props.sv
formal/tb_fb_props.sv
