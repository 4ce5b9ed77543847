+incdir+rtl/include
rtl/pkg/fb_pkg.sv
-f rtl/common/common.f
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
