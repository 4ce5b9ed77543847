+incdir+rtl/include
+incdir+dv/tb
rtl/pkg/fb_pkg.sv
-f rtl/common/common.f
rtl/models/fb_ram_tile.sv
rtl/models/fb_ram_merge.sv
rtl/cluster/fb_lb_tile.sv
rtl/cluster/fb_merge_node.sv
rtl/cluster/fb_merge_tree.sv
rtl/cluster/fb_merge_ingest.sv
rtl/cluster/fb_merge_spill.sv
rtl/cluster/fb_merge_dense.sv
rtl/cluster/fb_merge_acc.sv
dv/tb/fb_mem_pkg.sv
dv/tb/fb_model_pkg.sv
dv/tb/fb_fp32_dpi.c
dv/unit/merge/tb_merge.sv
