+incdir+rtl/include
rtl/pkg/fb_pkg.sv
rtl/common/fb_fifo.sv
rtl/common/fb_stream_check.sv
rtl/common/fb_scalar_check.sv
rtl/common/fb_skid.sv
rtl/common/fb_rr_arb.sv
rtl/common/fb_rst_sync.sv
rtl/common/fb_compound_add.sv
rtl/common/fb_fp32_add.sv
rtl/common/fb_fp32_mul.sv
rtl/common/fb_fp32_minmax.sv
rtl/cluster/fb_lb_tile.sv
rtl/cluster/fb_scanner_pkg.sv
rtl/cluster/fb_scanner_port.sv
rtl/cluster/fb_scanner_fetch.sv
rtl/cluster/fb_scanner_mem.sv
rtl/cluster/fb_scanner_out.sv
rtl/cluster/fb_scanner_task.sv
rtl/cluster/fb_scanner_bv.sv
rtl/cluster/fb_scanner_emit.sv
rtl/cluster/fb_scanner.sv
rtl/cluster/fb_writer_pack.sv
rtl/cluster/fb_writer_port.sv
rtl/cluster/fb_writer_mask.sv
rtl/cluster/fb_writer.sv
rtl/cluster/fb_isect.sv
rtl/cluster/fb_repeat.sv
rtl/cluster/fb_crd_drop.sv
rtl/cluster/fb_value_unit_alu.sv
rtl/cluster/fb_value_unit.sv
rtl/cluster/fb_reducer.sv
rtl/cluster/fb_merge_node.sv
rtl/cluster/fb_merge_tree.sv
rtl/cluster/fb_merge_ingest.sv
rtl/cluster/fb_merge_spill.sv
rtl/cluster/fb_merge_dense.sv
rtl/cluster/fb_merge_acc.sv
rtl/cluster/fb_xbar.sv
rtl/cluster/fb_cluster_cfg_check_pkg.sv
rtl/cluster/fb_cluster_cfg_usage.sv
rtl/cluster/fb_cluster_cfg_report.sv
rtl/cluster/fb_cluster_cfg_check.sv
rtl/cluster/fb_ring_check.sv
rtl/cluster/fb_cluster_cfg.sv
rtl/cluster/fb_ring_link.sv
rtl/cluster/fb_ring_stop.sv
rtl/cluster/fb_gather.sv
rtl/cluster/fb_cluster_ctl.sv
rtl/cluster/fb_cluster_tables.sv
rtl/cluster/fb_cluster.sv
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
rtl/cmd/fb_cmd_pkg.sv
rtl/cmd/fb_cmd_regs.sv
rtl/cmd/fb_cmd_ids.sv
rtl/cmd/fb_cmd_desc_buf.sv
rtl/cmd/fb_cmd_front.sv
rtl/cmd/fb_cmd_wdog.sv
rtl/cmd/fb_cmd_jobs.sv
rtl/cmd/fb_cmd_cpl.sv
rtl/cmd/fb_cmd_proc.sv
rtl/models/fb_ram_tile.sv
rtl/models/fb_ram_rob.sv
rtl/models/fb_ram_stage.sv
rtl/models/fb_ram_baddr.sv
rtl/models/fb_ram_merge.sv
rtl/models/fb_ram_desc.sv
rtl/top/fb_ring.sv
rtl/top/fb_top.sv
