+incdir+rtl/include
rtl/pkg/fb_pkg.sv
-f rtl/common/common.f
-f rtl/cluster/cluster.f
-f rtl/dma/dma.f
rtl/cmd/fb_cmd_pkg.sv
rtl/cmd/fb_cmd_regs.sv
rtl/cmd/fb_cmd_ids.sv
rtl/cmd/fb_cmd_front.sv
rtl/cmd/fb_cmd_wdog.sv
rtl/cmd/fb_cmd_jobs.sv
rtl/cmd/fb_cmd_cpl.sv
rtl/cmd/fb_cmd_proc.sv
rtl/top/fb_top.sv
